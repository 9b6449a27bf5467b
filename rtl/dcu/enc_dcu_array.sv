// Tag and data arrays of the data cache with their port arbitration.
module enc_dcu_array
  import enc_pkg::*;
  import enc_dcu_pkg::*;
(
  input  logic                                   clk_i,

  // Reset walk
  input  logic                                   walk_active_i,
  input  logic [DC_SET_W-1:0]                    walk_set_i,

  // Load pipes in A0
  input  dc_req_a0_t [NUM_LS_PIPES-1:0]          req_i,
  input  logic [NUM_LS_PIPES-1:0][DC_WAY_W-1:0]  pred_way_i,
  output logic [NUM_LS_PIPES-1:0]                tag_grant_o,
  output logic [NUM_LS_PIPES-1:0]                bank_grant_o,

  // Line pipe
  /* verilator lint_off UNUSEDSIGNAL */  // only op, set and way are needed here
  input  line_stage_t                            lp0_i,
  input  logic                                   lp0_bank_use_i,
  input  line_stage_t                            lp1_i,
  input  logic                                   lp1_bank_use_i,
  input  logic                                   lp1_fill_i,
  input  logic                                   lp1_read_line_i,
  input  logic [DC_WAY_W-1:0]                    lp1_hit_way_i,
  input  logic [TAG_ROW_W-1:0]                   tag_wdata_i,
  input  logic [LINE_BITS-1:0]                   fill_data_i,
  input  line_event_t                            event_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Atomic access in LP1
  input  logic                                   atomic_read_i,
  input  logic                                   atomic_write_i,
  input  logic [ROW_W-1:0]                       atomic_row_i,
  input  logic [DC_BANK_W-1:0]                   atomic_bank_i,
  input  logic [DW_BYTES-1:0]                    atomic_mask_i,
  input  logic [XLEN-1:0]                        atomic_wdata_i,

  // Store drain
  input  drain_t                                 drain_i,
  input  logic                                   drain_owned_i,
  output logic                                   drain_fire_o,
  output logic                                   drain_mark_o,

  // Array ports and read data
  output logic [NUM_LS_PIPES-1:0]                tag_we_o,
  output logic [NUM_LS_PIPES-1:0][DC_SET_W-1:0]  tag_addr_o,
  output logic [NUM_LS_PIPES-1:0][TAG_ROW_W-1:0] tag_rdata_o,
  output logic [DC_BANKS-1:0][XLEN-1:0]          bank_rdata_o
);

  localparam int unsigned PIPES = NUM_LS_PIPES;

  logic [PIPES-1:0]                   tag_req;
  logic [DC_BANKS-1:0]                bank_req;
  logic [DC_BANKS-1:0]                bank_we;
  logic [DC_BANKS-1:0][ROW_W-1:0]     bank_row;
  logic [DC_BANKS-1:0][DW_BYTES-1:0]  bank_mask;
  logic [DC_BANKS-1:0][XLEN-1:0]      bank_wdata;
  logic [DC_BANKS-1:0]                load_bank_use;
  logic [DC_SET_W-1:0]                drain_set;
  logic [DC_BANK_W-1:0]               drain_bank;
  logic                               drain_guard;
  logic                               drain_bank_free;
  logic [DC_BANKS-1:0]                drain_row_select;

  // ==========================================================================
  // LOAD PIPE GRANTS
  // ==========================================================================
  always_comb begin
    load_bank_use = '0;
    for (int p = 0; p < PIPES; p++) begin
      tag_grant_o[p] = !walk_active_i && !lp1_fill_i && !(p == 0 && lp0_i.op != LP_NONE);

      // A load yields to any urgent drain of its bank, even one that is
      // refused below, to keep the line state off the load's bank address.
      bank_grant_o[p] = req_i[p].sta
                        || (!lp0_bank_use_i && !lp1_bank_use_i
                            && !load_bank_use[req_i[p].bank]
                            && !(drain_i.valid && drain_i.urgent
                                 && drain_bank == req_i[p].bank));

      if (req_i[p].valid && !req_i[p].sta && bank_grant_o[p] && tag_grant_o[p]) begin
        load_bank_use[req_i[p].bank] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // STORE DRAIN
  // ==========================================================================
  assign drain_set  = drain_i.paddr[LINE_OFF_W +: DC_SET_W];
  assign drain_bank = drain_i.paddr[3 +: DC_BANK_W];

  // The line pipe owns a way from its LP0 read until the LSU has seen its
  // event. LP0 and LP1 of a fill or a snoop already hold every bank, so only
  // the event cycle needs a compare.
  assign drain_guard = !(event_i.valid && event_i.set == drain_set
                         && event_i.way == drain_i.way);

  assign drain_bank_free = !lp0_bank_use_i && !lp1_bank_use_i
                           && (drain_i.urgent || !load_bank_use[drain_bank]);

  assign drain_mark_o = !walk_active_i && drain_i.valid && drain_guard && drain_owned_i;
  assign drain_fire_o = drain_mark_o && drain_bank_free;

  // The row follows the drain whenever it may have the bank, so the late
  // ownership check only gates the enable.
  always_comb begin
    for (int b = 0; b < DC_BANKS; b++) begin
      drain_row_select[b] = drain_i.valid && drain_bank == DC_BANK_W'(b)
                            && (drain_i.urgent || !load_bank_use[b]);
    end
  end

  // ==========================================================================
  // TAG PORTS
  // ==========================================================================
  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      tag_req[p]    = 1'b0;
      tag_we_o[p]   = 1'b0;
      tag_addr_o[p] = req_i[p].set;
      if (walk_active_i) begin
        tag_req[p]    = 1'b1;
        tag_we_o[p]   = 1'b1;
        tag_addr_o[p] = walk_set_i;
      end else if (lp1_fill_i) begin
        tag_req[p]    = 1'b1;
        tag_we_o[p]   = 1'b1;
        tag_addr_o[p] = lp1_i.set;
      end else if (p == 0 && lp0_i.op != LP_NONE) begin
        tag_req[p]    = 1'b1;
        tag_addr_o[p] = lp0_i.set;
      end else if (req_i[p].valid) begin
        tag_req[p] = 1'b1;
      end
    end
  end

  for (genvar p = 0; p < PIPES; p++) begin : g_tag_copy
    enc_ram_1p #(
      .DEPTH (DC_SETS),
      .WIDTH (TAG_ROW_W)
    ) u_tags (
      .clk_i   (clk_i),
      .req_i   (tag_req[p]),
      .we_i    (tag_we_o[p]),
      .addr_i  (tag_addr_o[p]),
      .wdata_i (tag_wdata_i),
      .rdata_o (tag_rdata_o[p])
    );
  end

  // ==========================================================================
  // BANK PORTS
  // ==========================================================================
  // A fill reads its victim's row in LP0 whether or not the victim is dirty,
  // because a drain may still turn it to M in that cycle. LP1 decides from
  // the state it sees.
  always_comb begin
    for (int b = 0; b < DC_BANKS; b++) begin
      bank_req[b]   = 1'b0;
      bank_we[b]    = 1'b0;
      bank_row[b]   = '0;
      bank_mask[b]  = '1;
      bank_wdata[b] = fill_data_i[b*XLEN +: XLEN];
      if (lp1_fill_i) begin
        bank_req[b] = 1'b1;
        bank_we[b]  = 1'b1;
        bank_row[b] = {lp1_i.set, lp1_i.way};
      end else if (lp1_i.op == LP_ILINE || lp1_i.op == LP_SNOOP) begin
        bank_req[b] = lp1_read_line_i;
        bank_row[b] = {lp1_i.set, lp1_hit_way_i};
      end else if (lp1_i.op == LP_ATOMIC) begin
        bank_req[b]   = (atomic_read_i || atomic_write_i) && atomic_bank_i == DC_BANK_W'(b);
        bank_we[b]    = atomic_write_i;
        bank_row[b]   = atomic_row_i;
        bank_mask[b]  = atomic_mask_i;
        bank_wdata[b] = atomic_wdata_i;
      end else if (lp0_bank_use_i) begin
        bank_req[b] = 1'b1;
        bank_row[b] = {lp0_i.set, lp0_i.way};
      end else if (drain_row_select[b]) begin
        bank_req[b]   = drain_fire_o;
        bank_we[b]    = 1'b1;
        bank_row[b]   = {drain_set, drain_i.way};
        bank_mask[b]  = drain_i.mask;
        bank_wdata[b] = drain_i.data;
      end else begin
        for (int p = PIPES - 1; p >= 0; p--) begin
          if (req_i[p].valid && !req_i[p].sta && bank_grant_o[p] && tag_grant_o[p]
              && req_i[p].bank == DC_BANK_W'(b)) begin
            bank_req[b] = 1'b1;
            bank_row[b] = {req_i[p].set, pred_way_i[p]};
          end
        end
      end
    end
  end

  enc_dcu_data u_data (
    .clk_i        (clk_i),
    .bank_req_i   (bank_req),
    .bank_we_i    (bank_we),
    .bank_row_i   (bank_row),
    .bank_mask_i  (bank_mask),
    .bank_wdata_i (bank_wdata),
    .bank_rdata_o (bank_rdata_o)
  );

endmodule

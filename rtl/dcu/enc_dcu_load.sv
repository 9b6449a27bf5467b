// One load pipe of the data cache from A1 to A3: tag compare and response.
module enc_dcu_load
  import enc_pkg::*;
  import enc_dcu_pkg::*;
(
  input  logic                               clk_i,
  input  logic                               rst_ni,

  // A0
  // verilator lint_off UNUSEDSIGNAL
  // The request's way arrives already folded into pred_way_i
  input  dc_req_a0_t                         req_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                               reject_i,
  input  logic [DC_WAY_W-1:0]                pred_way_i,

  // Arrays, read at the end of A0
  input  logic [TAG_ROW_W-1:0]               tag_rdata_i,
  input  logic [DC_BANKS-1:0][XLEN-1:0]      bank_rdata_i,
  input  mesi_e [DC_SETS-1:0][DC_WAYS-1:0]   state_i,

  // Tag write of the line pipe on this edge
  input  logic                               tag_write_i,
  input  logic [DC_SET_W-1:0]                tag_write_set_i,
  input  logic                               upgrade_i,

  // A2
  input  dc_tag_a2_t                         tag_i,
  output dc_resp_a2_t                        resp_o,
  output logic                               hit_o,
  output logic [DC_WAY_W-1:0]                way_o,
  output logic [DC_SET_W-1:0]                set_o,
  output logic [SETPRED_HASH_W-1:0]          hash_o,

  // A3
  output logic                               a3_stale_o,
  output logic                               a3_shared_o
);

  // ==========================================================================
  // STAGES
  // ==========================================================================
  typedef struct packed {
    logic                      valid;
    logic                      sta;
    logic                      reject;
    logic [DC_SET_W-1:0]       set;
    logic [DC_BANK_W-1:0]      bank;
    logic [SETPRED_HASH_W-1:0] hash;
    logic [DC_WAY_W-1:0]       pred_way;
  } stage_t;

  stage_t               a1_q;
  stage_t               a2_q;
  logic                 a2_stale_q;
  logic [TAG_ROW_W-1:0] a2_tags_q;
  logic [XLEN-1:0]      a2_data_q;
  logic                 a3_valid_q;
  logic                 a3_stale_q;
  logic                 a3_shared_q;
  mesi_e                a2_state;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a1_q        <= '0;
      a2_q        <= '0;
      a2_stale_q  <= 1'b0;
      a3_valid_q  <= 1'b0;
      a3_stale_q  <= 1'b0;
      a3_shared_q <= 1'b0;
    end else begin
      a1_q.valid    <= req_i.valid;
      a1_q.sta      <= req_i.sta;
      a1_q.reject   <= reject_i;
      a1_q.set      <= req_i.set;
      a1_q.bank     <= req_i.bank;
      a1_q.hash     <= req_i.hash;
      a1_q.pred_way <= pred_way_i;

      // A fill that writes the set after the tag read makes the read stale
      a2_q       <= a1_q;
      a2_stale_q <= tag_write_i && (tag_write_set_i == a1_q.set);

      a3_valid_q  <= a2_q.valid;
      // An upgrade in A2 turns the S that A2 read into E, so a CleanUnique
      // asked for in A3 would be a second one for a line that is now owned
      a3_stale_q  <= a2_stale_q || a2_q.reject
                     || ((tag_write_i || upgrade_i) && (tag_write_set_i == a2_q.set));
      a3_shared_q <= hit_o && (a2_state == MESI_S);
    end
  end

  always_ff @(posedge clk_i) begin
    if (a1_q.valid) begin
      a2_tags_q <= tag_rdata_i;
      a2_data_q <= bank_rdata_i[a1_q.bank];
    end
  end

  // ==========================================================================
  // TAG COMPARE (A2)
  // ==========================================================================
  logic [DC_WAYS-1:0] hits;

  always_comb begin
    for (int w = 0; w < DC_WAYS; w++) begin
      hits[w] = (state_i[a2_q.set][w] != MESI_I) && (a2_tags_q[w*DC_TAG_W+:DC_TAG_W] == tag_i.tag);
    end
    way_o = '0;
    for (int w = DC_WAYS - 1; w >= 0; w--) begin
      if (hits[w]) begin
        way_o = DC_WAY_W'(w);
      end
    end
  end

  assign hit_o    = a2_q.valid && tag_i.valid && (|hits) && !a2_q.reject && !a2_stale_q;
  assign a2_state = hit_o ? state_i[a2_q.set][way_o] : MESI_I;
  assign set_o    = a2_q.set;
  assign hash_o   = a2_q.hash;

  always_comb begin
    resp_o                = '0;
    resp_o.hit            = hit_o;
    resp_o.way            = way_o;
    resp_o.state          = a2_state;
    resp_o.set_mispredict = hit_o && !a2_q.sta && (way_o != a2_q.pred_way);
    resp_o.bank_conflict  = a2_q.valid && (a2_q.reject || a2_stale_q);
    resp_o.data           = a2_data_q;
  end

  // ==========================================================================
  // MISS CONTEXT (A3)
  // ==========================================================================
  assign a3_stale_o = a3_valid_q && a3_stale_q;

  // The bank is needed only in A1
  logic unused_bank;
  assign unused_bank = ^a2_q.bank;
  assign a3_shared_o = a3_valid_q && a3_shared_q;

endmodule

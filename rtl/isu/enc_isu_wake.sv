// Wakeup delay lines, write-port reservation and divider occupancy.
module enc_isu_wake
  import enc_pkg::*;
  import enc_isu_pkg::*;
(
  input  logic                                              clk_i,
  input  logic                                              rst_ni,
  input  logic                                              flush_i,
  // Shared interface structs: only some of their fields are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input  redirect_t                                         redirect_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                                              phase_i,
  input  shadow_t                                           reject_i,
  input  shadow_t                                           confirm_i,
  input  select_t   [NUM_FX_PIPES-1:0]                      fx_select_i,
  input  select_t   [NUM_LS_PIPES-1:0]                      ls_select_i,
  input  select_t                                           fp_select_i,
  input  wake_bus_t [NUM_FX_PIPES-1:0][1:0]                 fx_wake_i,        // ALU results of both FX picks
  input  recycle_t  [NUM_LS_PIPES-1:0]                      recycle_i,
  input  wakeup_t                                           div_wakeup_i,
  input  wakeup_t                                           fdiv_wakeup_i,
  input  logic                                              div_killed_i,
  input  logic                                              fdiv_killed_i,
  output wake_bus_t [NUM_BUSES-1:0]                         wake_o,
  output logic      [ISU_SIDES-1:0][NUM_WAKE_CLASSES-1:0]   fx_block_next_o,   // classes blocked next cycle
  output logic      [NUM_WAKE_CLASSES-1:0]                  fp_block_next_o
);

  localparam int unsigned LINES = NUM_FX_PIPES + NUM_LS_PIPES + 1;

  // Shadow id of a load issued now on an LS pipe
  function automatic shadow_t own_shadow(int pipe, logic phase);
    shadow_t own;
    own = '0;
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      if (p == pipe) begin
        own[p*PHASES+int'(phase)] = 1'b1;
      end
    end
    return own;
  endfunction

  // ==========================================================================
  // DELAY LINES
  // ==========================================================================
  wake_record_t [LINES-1:0][PIPE_W-1:0] line_q;
  wake_record_t [LINES-1:0][PIPE_W-1:0] line_d;
  select_t      [LINES-1:0]             line_select;
  logic         [LINES-1:0]             insert;
  wake_record_t [LINES-1:0]             insert_record;
  int unsigned                          insert_stage [LINES];

  assign line_select[BUS_FX0] = fx_select_i[0];
  assign line_select[BUS_FX1] = fx_select_i[1];
  assign line_select[BUS_LS0] = ls_select_i[0];
  assign line_select[BUS_LS1] = ls_select_i[1];
  assign line_select[BUS_FP]  = fp_select_i;

  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      insert[l]        = 1'b0;
      insert_stage[l]  = 0;
      insert_record[l] = '0;
      insert_record[l].is_fp  = line_select[l].tag.dst_fp;
      insert_record[l].preg   = line_select[l].tag.pdst;
      insert_record[l].cancel = line_select[l].shadow;
      insert_record[l].aged   = 1'b1;
      insert_record[l].gct    = line_select[l].tag.gct;
      insert_record[l].slot   = line_select[l].tag.slot;
      if (line_select[l].live) begin
        unique case (line_select[l].wake)
          WAKE_MUL: begin
            insert[l]       = 1'b1;
            insert_stage[l] = LAT_MUL - 2;
          end
          WAKE_LOAD: begin
            insert[l]       = 1'b1;
            insert_stage[l] = LAT_LOAD - 2;
            insert_record[l].own = own_shadow(l - BUS_LS0, phase_i);
          end
          WAKE_FMA: begin
            insert[l]       = 1'b1;
            insert_stage[l] = LAT_FMA - 2;
          end
          WAKE_FMISC: begin
            insert[l]       = 1'b1;
            insert_stage[l] = LAT_FMISC - 2;
          end
          default: ;
        endcase
      end
    end

    // A recycled load takes the pipe slot, so it never meets a selection here
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      if (recycle_i[p].valid && recycle_i[p].dst_valid) begin
        insert[NUM_FX_PIPES + p]        = 1'b1;
        insert_stage[NUM_FX_PIPES + p]  = LAT_LOAD - 2;
        insert_record[NUM_FX_PIPES + p] = '0;
        insert_record[NUM_FX_PIPES + p].is_fp = recycle_i[p].is_fp;
        insert_record[NUM_FX_PIPES + p].preg  = recycle_i[p].pdst;
        insert_record[NUM_FX_PIPES + p].own   = own_shadow(p, phase_i);
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      for (int k = 0; k < PIPE_W; k++) begin
        wake_record_t record;
        logic         drop;
        record = (k + 1 < PIPE_W) ? line_q[l][k+1] : '0;
        drop   = flush_i ||
                 (|(record.cancel & reject_i)) ||
                 (redirect_i.valid && record.aged &&
                  younger_than(record.gct, record.slot, redirect_i.gct, redirect_i.slot));
        record.cancel = record.cancel & ~confirm_i;
        record.valid  = record.valid && !drop;
        if (insert[l] && (insert_stage[l] == k) && !flush_i) begin
          record       = insert_record[l];
          record.valid = 1'b1;
        end
        line_d[l][k] = record;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < LINES; l++) begin
        for (int k = 0; k < PIPE_W; k++) begin
          line_q[l][k].valid <= 1'b0;
        end
      end
    end else begin
      for (int l = 0; l < LINES; l++) begin
        for (int k = 0; k < PIPE_W; k++) begin
          line_q[l][k].valid <= line_d[l][k].valid;
          if (line_d[l][k].valid) begin
            line_q[l][k] <= line_d[l][k];
          end
        end
      end
    end
  end

  // ==========================================================================
  // BROADCAST
  // ==========================================================================
  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      wake_record_t head;
      head         = line_q[l][0];
      wake_o[l]    = '0;
      wake_o[l].valid  = head.valid && !(|(head.cancel & reject_i)) &&
                         !flush_i &&
                         !(redirect_i.valid && head.aged &&
                           younger_than(head.gct, head.slot, redirect_i.gct, redirect_i.slot));
      wake_o[l].is_fp  = head.is_fp;
      wake_o[l].preg   = head.preg;
      wake_o[l].shadow = head.own | (head.cancel & ~confirm_i);
    end

    // Single-cycle results wake in their select cycle
    for (int f = 0; f < NUM_FX_PIPES; f++) begin
      if (fx_wake_i[f][0].valid) begin
        wake_o[f] = fx_wake_i[f][0];
      end
    end
    wake_o[BUS_FX0_SECOND] = fx_wake_i[0][1];
    wake_o[BUS_FX1_SECOND] = fx_wake_i[1][1];

    wake_o[BUS_DIV].valid   = div_wakeup_i.valid;
    wake_o[BUS_DIV].is_fp   = div_wakeup_i.is_fp;
    wake_o[BUS_DIV].preg    = div_wakeup_i.preg;
    wake_o[BUS_DIV].shadow  = '0;
    wake_o[BUS_FDIV].valid  = fdiv_wakeup_i.valid;
    wake_o[BUS_FDIV].is_fp  = fdiv_wakeup_i.is_fp;
    wake_o[BUS_FDIV].preg   = fdiv_wakeup_i.preg;
    wake_o[BUS_FDIV].shadow = '0;
  end

  // ==========================================================================
  // WRITE-PORT RESERVATION
  // ==========================================================================
  // slot_q[k] set: the port is written k cycles from now
  logic [RESV_W-1:0] fx_slot_q;
  logic [RESV_W-1:0] fx_slot_d;
  logic [RESV_W-1:0] fp_slot_q;
  logic [RESV_W-1:0] fp_slot_d;

  always_comb begin
    fx_slot_d = fx_slot_q >> 1;
    fp_slot_d = fp_slot_q >> 1;
    if (fx_select_i[0].live && (fx_select_i[0].wake == WAKE_ALU)) begin
      fx_slot_d[WRITE_ALU-1] = 1'b1;
    end
    if (fx_select_i[0].live && (fx_select_i[0].wake == WAKE_MUL)) begin
      fx_slot_d[WRITE_MUL-1] = 1'b1;
    end
    if (div_wakeup_i.valid) begin
      fx_slot_d[WAKE_AHEAD-1] = 1'b1;
    end
    if (fp_select_i.live && (fp_select_i.wake == WAKE_FMISC)) begin
      fp_slot_d[WRITE_FMISC-1] = 1'b1;
    end
    if (fp_select_i.live && (fp_select_i.wake == WAKE_FMA)) begin
      fp_slot_d[WRITE_FMA-1] = 1'b1;
    end
    if (fdiv_wakeup_i.valid) begin
      fp_slot_d[WAKE_AHEAD-1] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fx_slot_q <= '0;
      fp_slot_q <= '0;
    end else begin
      fx_slot_q <= fx_slot_d;
      fp_slot_q <= fp_slot_d;
    end
  end

  // ==========================================================================
  // DIVIDERS
  // ==========================================================================
  logic                       div_busy_q;
  logic                       fdiv_busy_q;
  logic [1:0]                 div_hold_q;
  logic [1:0]                 fdiv_hold_q;
  gct_tag_t                   div_gct_q;
  gct_tag_t                   fdiv_gct_q;
  logic [SLOT_W-1:0]          div_slot_q;
  logic [SLOT_W-1:0]          fdiv_slot_q;
  logic                       div_blocked;
  logic                       fdiv_blocked;
  logic                       div_gone;
  logic                       fdiv_gone;

  assign div_gone  = flush_i || div_killed_i || div_wakeup_i.valid ||
                     (redirect_i.valid && younger_than(div_gct_q, div_slot_q,
                                                       redirect_i.gct, redirect_i.slot));
  assign fdiv_gone = flush_i || fdiv_killed_i || fdiv_wakeup_i.valid ||
                     (redirect_i.valid && younger_than(fdiv_gct_q, fdiv_slot_q,
                                                       redirect_i.gct, redirect_i.slot));

  logic       div_busy_d;
  logic       fdiv_busy_d;
  logic [1:0] div_hold_d;
  logic [1:0] fdiv_hold_d;

  always_comb begin
    div_busy_d  = div_busy_q;
    fdiv_busy_d = fdiv_busy_q;
    div_hold_d  = div_hold_q;
    fdiv_hold_d = fdiv_hold_q;
    if (fx_select_i[0].live && (fx_select_i[0].wake == WAKE_DIV)) begin
      div_busy_d = 1'b1;
    end else if (div_gone) begin
      div_busy_d = 1'b0;
    end
    if (fp_select_i.live && (fp_select_i.wake == WAKE_FDIV)) begin
      fdiv_busy_d = 1'b1;
    end else if (fdiv_gone) begin
      fdiv_busy_d = 1'b0;
    end
    if (div_wakeup_i.valid) begin
      div_hold_d = 2'(WAKE_AHEAD - 1);
    end else if (div_hold_q != '0) begin
      div_hold_d = div_hold_q - 1'b1;
    end
    if (fdiv_wakeup_i.valid) begin
      fdiv_hold_d = 2'(WAKE_AHEAD - 1);
    end else if (fdiv_hold_q != '0) begin
      fdiv_hold_d = fdiv_hold_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_busy_q  <= 1'b0;
      fdiv_busy_q <= 1'b0;
      div_hold_q  <= '0;
      fdiv_hold_q <= '0;
      div_gct_q   <= '0;
      fdiv_gct_q  <= '0;
      div_slot_q  <= '0;
      fdiv_slot_q <= '0;
    end else begin
      div_busy_q  <= div_busy_d;
      fdiv_busy_q <= fdiv_busy_d;
      div_hold_q  <= div_hold_d;
      fdiv_hold_q <= fdiv_hold_d;
      if (fx_select_i[0].live && (fx_select_i[0].wake == WAKE_DIV)) begin
        div_gct_q  <= fx_select_i[0].tag.gct;
        div_slot_q <= fx_select_i[0].tag.slot;
      end
      if (fp_select_i.live && (fp_select_i.wake == WAKE_FDIV)) begin
        fdiv_gct_q  <= fp_select_i.tag.gct;
        fdiv_slot_q <= fp_select_i.tag.slot;
      end
    end
  end

  // The busy bit still covers the announcement cycle, so the announcement
  // itself stays out of the select loop
  assign div_blocked  = div_busy_d || (div_hold_d != '0);
  assign fdiv_blocked = fdiv_busy_d || (fdiv_hold_d != '0);

  // ==========================================================================
  // PORT BLOCKS
  // ==========================================================================
  // While a divide is in flight no two neighbouring write slots are claimed,
  // so the divider always finds a free slot within two cycles to announce into.
  // The blocks are given for the next cycle, so the sides can register them
  // per entry and keep them off the start of the select path
  logic [NUM_WAKE_CLASSES-1:0] fx0_block_d;
  logic [NUM_WAKE_CLASSES-1:0] fp_block_d;

  always_comb begin
    fx0_block_d = '0;
    fp_block_d  = '0;

    fx0_block_d[WAKE_ALU] = fx_slot_d[WRITE_ALU] ||
                            (div_busy_d && (fx_slot_d[WRITE_ALU-1] || fx_slot_d[WRITE_ALU+1]));
    fx0_block_d[WAKE_MUL] = fx_slot_d[WRITE_MUL] ||
                            (div_busy_d && (fx_slot_d[WRITE_MUL-1] || fx_slot_d[WRITE_MUL+1]));
    fx0_block_d[WAKE_DIV] = div_blocked;

    fp_block_d[WAKE_FMISC] = fp_slot_d[WRITE_FMISC] ||
                             (fdiv_busy_d && (fp_slot_d[WRITE_FMISC-1] || fp_slot_d[WRITE_FMISC+1]));
    fp_block_d[WAKE_FMA]   = fp_slot_d[WRITE_FMA] ||
                             (fdiv_busy_d && (fp_slot_d[WRITE_FMA-1] || fp_slot_d[WRITE_FMA+1]));
    fp_block_d[WAKE_FDIV]  = fdiv_blocked;
  end

  // FX1 has neither multiplier nor divider
  always_comb begin
    fx_block_next_o    = '0;
    fx_block_next_o[0] = fx0_block_d;
    fx_block_next_o[1][WAKE_MUL] = 1'b1;
    fx_block_next_o[1][WAKE_DIV] = 1'b1;
    fp_block_next_o    = fp_block_d;
  end

endmodule

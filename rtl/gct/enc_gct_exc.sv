// Record of the oldest exception in flight, fed by every exception report.
module enc_gct_exc
  import enc_pkg::*;
  import enc_gct_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            rst_ni,

  input  gct_tag_t                        head_i,
  input  gct_tag_t                        tail_i,
  input  logic [GCT_DEPTH-1:0][SLOTS-1:0] live_i,

  // REPORTS
  // Results, flags and branch outcomes of a finish are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  input  finish_t [FINISH_BUSES-1:0]      finish_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  exc_record_t                     sys_report_i,
  input  order_flush_t                    order_i,
  input  logic                            dispatch_i,
  // Only the exception fields of the dispatched group are read
  /* verilator lint_off UNUSEDSIGNAL */
  input  disp_group_t                     dispatch_group_i,
  input  redirect_t                       redirect_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                            flush_i,

  output exc_record_t                     exc_o
);

  // Reports are registered for one cycle before they are compared with the
  // record, to keep the finish buses off the comparison tree. A slot that
  // reports an exception is never marked done, so its group cannot complete
  // while the report is in that register.
  localparam int unsigned REPORTS = FINISH_BUSES + 2;

  exc_record_t report [REPORTS];
  exc_record_t report_q [REPORTS];
  exc_record_t level_one [4];
  exc_record_t level_two [2];
  exc_record_t oldest;
  exc_record_t exc_q;

  // ==========================================================================
  // HELPERS
  // ==========================================================================
  function automatic logic slot_live(logic [GCT_IDX_W-1:0] index, logic [SLOT_W-1:0] slot);
    logic live;
    live = 1'b0;
    for (int e = 0; e < GCT_DEPTH; e++) begin
      for (int k = 0; k < SLOTS; k++) begin
        if (index == GCT_IDX_W'(e) && slot == SLOT_W'(k)) begin
          live = live_i[e][k];
        end
      end
    end
    return live;
  endfunction

  function automatic exc_record_t pick(exc_record_t low, exc_record_t high);
    return exc_replaces(high, low) ? high : low;
  endfunction

  // A record survives a mispredict only when it is not younger than the
  // branch's slot, and never survives a flush
  function automatic exc_record_t trimmed(exc_record_t record);
    exc_record_t result;
    result = record;
    if (redirect_i.valid && record.valid &&
        (gct_older(redirect_i.gct, record.gct) ||
         (record.gct == redirect_i.gct && record.slot > redirect_i.slot))) begin
      result.valid = 1'b0;
    end
    if (flush_i) begin
      result.valid = 1'b0;
    end
    return result;
  endfunction

  // ==========================================================================
  // REPORTS
  // ==========================================================================
  always_comb begin
    // Illegal system op, ECALL and EBREAK found in EX
    report[0] = sys_report_i;

    // Finish buses
    for (int b = 0; b < FINISH_BUSES; b++) begin
      report[1+b]       = '0;
      report[1+b].valid = finish_i[b].valid && finish_i[b].exc.valid
                       && in_flight(finish_i[b].gct, head_i, tail_i)
                       && slot_live(finish_i[b].gct.idx, finish_i[b].slot);
      report[1+b].gct   = finish_i[b].gct;
      report[1+b].slot  = finish_i[b].slot;
      report[1+b].cause = finish_i[b].exc.cause;
      report[1+b].tval  = finish_i[b].tval;
    end

    // Ordering violation refetches from the load's group start, and a fetch
    // or decode exception arrives with its group. They share one report:
    // when both come, the dispatched group is younger than the load's and
    // is removed by whatever removes the ordering record.
    report[REPORTS-1]        = '0;
    report[REPORTS-1].valid  = order_i.valid && in_flight(order_i.gct, head_i, tail_i);
    report[REPORTS-1].gct    = order_i.gct;
    report[REPORTS-1].cause  = EXC_FLUSH_ORDER;
    report[REPORTS-1].scalar = order_i.scalar;
    if (!report[REPORTS-1].valid) begin
      for (int k = SLOTS - 1; k >= 0; k--) begin
        if (dispatch_i && dispatch_group_i.uop[k].valid && dispatch_group_i.uop[k].exc.valid) begin
          report[REPORTS-1]            = '0;
          report[REPORTS-1].valid      = 1'b1;
          report[REPORTS-1].gct        = tail_i;
          report[REPORTS-1].slot       = SLOT_W'(k);
          report[REPORTS-1].cause      = dispatch_group_i.uop[k].exc.cause;
          report[REPORTS-1].tval       = XLEN'(dispatch_group_i.uop[k].imm);
          report[REPORTS-1].tval_is_pc = dispatch_group_i.uop[k].exc.cause inside
                                         {EXC_INSTR_MISALIGNED, EXC_INSTR_ACCESS, EXC_INSTR_PAGE};
          report[REPORTS-1].tval_hi    = dispatch_group_i.uop[k].exc_tval_hi;
        end
      end
    end
  end

  // ==========================================================================
  // COMPARISON TREE
  // ==========================================================================
  // The record sits at the low end and keeps ties
  always_comb begin
    level_one[0] = pick(exc_q, report_q[0]);
    level_one[1] = pick(report_q[1], report_q[2]);
    level_one[2] = pick(report_q[3], report_q[4]);
    level_one[3] = pick(report_q[5], report_q[6]);
    level_two[0] = pick(level_one[0], level_one[1]);
    level_two[1] = pick(level_one[2], level_one[3]);
    oldest       = pick(level_two[0], level_two[1]);
  end

  // ==========================================================================
  // REGISTERS
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exc_q <= '0;
      for (int r = 0; r < REPORTS; r++) begin
        report_q[r] <= '0;
      end
    end else begin
      exc_q <= trimmed(oldest);
      for (int r = 0; r < REPORTS; r++) begin
        report_q[r] <= trimmed(report[r]);
      end
    end
  end

  assign exc_o = exc_q;

endmodule

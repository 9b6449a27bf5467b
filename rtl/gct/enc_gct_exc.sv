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
  input  logic                            complete_i,       // head group completes this cycle

  output exc_record_t                     exc_o,
  output logic                            head_report_o     // head group's report registered
);

  // Finish and ordering reports are registered for one cycle before they are
  // compared with the record, to keep the buses off the comparison tree. A
  // slot that reports an exception is never marked done, so its group cannot
  // complete while the report is in that register. A late store fault names
  // a slot that finished already, so its report is dropped when its group
  // completes in the same cycle, and the head waits while it is in the
  // register. The FX finish buses carry
  // only system-op verdicts and faults carried from decode, which the two
  // direct reports below already give, so they are not taken here.
  localparam int unsigned FINISH_REPORTS = NUM_LS_PIPES + 1;
  localparam int unsigned FIRST_LS_BUS = NUM_FX_PIPES;

  exc_record_t       report [FINISH_REPORTS];
  exc_record_t       report_q [FINISH_REPORTS];
  logic              order_valid_q;
  gct_tag_t          order_gct_q;
  logic              order_scalar_q;
  exc_record_t       order_report;
  exc_record_t       dispatch_report;
  exc_record_t       level_one [2];
  exc_record_t       level_two;
  exc_record_t       oldest;
  exc_record_t       exc_d;
  exc_record_t       exc_q;

  // ==========================================================================
  // HELPERS
  // ==========================================================================
  // The selects are exclusive. An OR of them builds a tree, where a chain of
  // conditional assignments was kept as a priority chain by synthesis.
  function automatic logic slot_live(logic [GCT_IDX_W-1:0] index, logic [SLOT_W-1:0] slot);
    logic live;
    live = 1'b0;
    for (int e = 0; e < GCT_DEPTH; e++) begin
      for (int k = 0; k < SLOTS; k++) begin
        live = live || ((index == GCT_IDX_W'(e)) && (slot == SLOT_W'(k)) && live_i[e][k]);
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
    if (redirect_i.valid && record.valid && (gct_older(
            redirect_i.gct, record.gct
        ) || (record.gct == redirect_i.gct && record.slot > redirect_i.slot))) begin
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
  // Load-store and FP finish buses
  always_comb begin
    for (int r = 0; r < FINISH_REPORTS; r++) begin
      automatic int unsigned b = (r < NUM_LS_PIPES) ? FIRST_LS_BUS + r : FINISH_BUSES - 1;
      report[r]       = '0;
      report[r].valid = finish_i[b].valid && finish_i[b].exc.valid
                     && in_flight(finish_i[b].gct, head_i, tail_i)
                     && slot_live(finish_i[b].gct.idx, finish_i[b].slot)
                     && !(complete_i && (finish_i[b].gct == head_i));
      report[r].gct   = finish_i[b].gct;
      report[r].slot  = finish_i[b].slot;
      report[r].cause = finish_i[b].exc.cause;
      report[r].tval  = finish_i[b].tval;
      // Only loads and stores carry guest trap values
      if (r < NUM_LS_PIPES) begin
        report[r].htrap = finish_i[b].htrap;
      end
    end
  end

  // Ordering violation: refetch from the start of the load's group
  always_comb begin
    order_report        = '0;
    order_report.valid  = order_valid_q;
    order_report.gct    = order_gct_q;
    order_report.cause  = EXC_FLUSH_ORDER;
    order_report.scalar = order_scalar_q;
  end

  // Fetch or decode exception carried by the dispatched group. That group is
  // the youngest, so it takes the record only when nothing older holds it.
  always_comb begin
    dispatch_report = '0;
    for (int k = SLOTS - 1; k >= 0; k--) begin
      if (dispatch_i && dispatch_group_i.uop[k].valid && dispatch_group_i.uop[k].exc.valid) begin
        dispatch_report            = '0;
        dispatch_report.valid      = 1'b1;
        dispatch_report.gct        = tail_i;
        dispatch_report.slot       = SLOT_W'(k);
        dispatch_report.cause      = dispatch_group_i.uop[k].exc.cause;
        dispatch_report.tval       = XLEN'(dispatch_group_i.uop[k].imm);
        dispatch_report.tval_is_pc = dispatch_group_i.uop[k].exc.cause inside
                                     {EXC_INSTR_MISALIGNED, EXC_INSTR_ACCESS, EXC_INSTR_PAGE,
                                      EXC_INSTR_GUEST_PAGE};
        dispatch_report.tval_hi    = dispatch_group_i.uop[k].exc_tval_hi;
      end
    end
  end

  // ==========================================================================
  // COMPARISON TREE
  // ==========================================================================
  // The record sits at the low end and keeps ties. A system op runs alone at
  // the head with nothing else in flight, so its report (illegal, ECALL,
  // EBREAK) is written without a compare.
  always_comb begin
    level_one[0] = pick(exc_q, order_report);
    level_one[1] = pick(report_q[0], report_q[1]);
    level_two    = pick(level_one[0], level_one[1]);
    oldest       = pick(level_two, report_q[FINISH_REPORTS-1]);
    if (sys_report_i.valid) begin
      exc_d = sys_report_i;
    end else if (oldest.valid) begin
      exc_d = oldest;
    end else begin
      exc_d = dispatch_report;
    end
  end

  // ==========================================================================
  // REGISTERS
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exc_q          <= '0;
      order_valid_q  <= 1'b0;
      order_gct_q    <= '0;
      order_scalar_q <= 1'b0;
      for (int r = 0; r < FINISH_REPORTS; r++) begin
        report_q[r] <= '0;
      end
    end else begin
      exc_q <= trimmed(exc_d);
      for (int r = 0; r < FINISH_REPORTS; r++) begin
        report_q[r] <= trimmed(report[r]);
      end
      order_valid_q <= order_i.valid && in_flight(
          order_i.gct, head_i, tail_i
      ) && !flush_i && !(redirect_i.valid && gct_older(
          redirect_i.gct, order_i.gct
      ));
      if (order_i.valid) begin
        order_gct_q    <= order_i.gct;
        order_scalar_q <= order_i.scalar;
      end
    end
  end

  assign exc_o = exc_q;

  always_comb begin
    head_report_o = 1'b0;
    for (int r = 0; r < FINISH_REPORTS; r++) begin
      head_report_o = head_report_o || (report_q[r].valid && (report_q[r].gct == head_i));
    end
  end

endmodule

// Interface and queue assertions of the load-store unit, bound into enc_lsu.
// verilator lint_off SYNCASYNCNET
// Assertions sample the reset to disable themselves, which is not a flop
module enc_lsu_chk
  import enc_pkg::*;
  import enc_lsu_pkg::*;
(
  // verilator lint_off UNUSEDSIGNAL
  // The checker reads only the fields its properties name
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  flush_t                            gct_flush_i,
  input  disp_group_t                       idu_dispatch_i,
  input  logic [LSQ_IDX_W:0]                lsu_idu_lq_free_o,
  input  logic [LSQ_IDX_W:0]                lsu_idu_sq_free_o,
  input  issue_t   [NUM_LS_PIPES-1:0]       isu_ls_issue_i,
  input  recycle_t [NUM_LS_PIPES-1:0]       lsu_isu_recycle_o,
  input  logic     [NUM_LS_PIPES-1:0]       lsu_isu_reject_o,
  input  wb_t      [NUM_LS_PIPES-1:0]       lsu_wb_o,
  input  finish_t  [NUM_LS_PIPES-1:0]       lsu_gct_finish_o,
  input  csr_state_t                        gct_csr_i,
  input  tlb_req_t  [NUM_LS_PIPES-1:0]      lsu_mmu_req_o,
  input  tlb_resp_t [NUM_LS_PIPES-1:0]      mmu_lsu_resp_i,
  input  dc_tag_a2_t    [NUM_LS_PIPES-1:0]  lsu_dcu_tag_o,
  input  dc_miss_req_t  [NUM_LS_PIPES-1:0]  lsu_dcu_miss_o,
  input  line_event_t                       dcu_lsu_event_i,
  input  drain_t                            lsu_dcu_drain_o,
  input  logic                              dcu_lsu_drain_ready_i,
  input  own_req_t                          lsu_dcu_own_o,
  input  logic                              dcu_lsu_own_ready_i,
  input  logic                              lsu_gct_side_effect_o,
  input  io_req_t                           lsu_dcu_io_o,
  input  logic                              dcu_lsu_io_ready_i,
  input  io_resp_t                          dcu_lsu_io_resp_i,
  input  atomic_req_t                       lsu_dcu_atomic_o,
  input  logic                              dcu_lsu_atomic_ready_i,
  input  recycle_t [NUM_LS_PIPES-1:0]       lq_recycle,
  input  recycle_t                          head_recycle,
  input  ls_op_t   [NUM_LS_PIPES-1:0]       lq_recycle_op,
  input  ls_op_t                            head_recycle_op,
  input  finish_t  [NUM_LS_PIPES-1:0]       pipe_finish
  // verilator lint_on UNUSEDSIGNAL
);

  // ==========================================================================
  // DISPATCH
  // ==========================================================================
  // verilator lint_off UNUSEDSIGNAL
  // Only the micro-op classes are counted
  function automatic int unsigned count_fu(disp_group_t group, fu_e fu);
    int unsigned n;
    n = 0;
    for (int s = 0; s < SLOTS; s++) begin
      if (group.uop[s].valid && (group.uop[s].fu == fu)) begin
        n++;
      end
    end
    return n;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  a_free_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(lsu_idu_lq_free_o) <= LQ_DEPTH) && (32'(lsu_idu_sq_free_o) <= SQ_DEPTH));

  a_dispatch_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idu_dispatch_i.valid |-> (count_fu(
      idu_dispatch_i, FU_LD
  ) <= lsu_idu_lq_free_o) && (count_fu(
      idu_dispatch_i, FU_STA
  ) <= lsu_idu_sq_free_o));

  a_no_dispatch_in_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gct_flush_i.valid |-> !idu_dispatch_i.valid);

  // ==========================================================================
  // PIPES
  // ==========================================================================
  logic flush_last_q;

  always_ff @(posedge clk_i) begin
    flush_last_q <= gct_flush_i.valid;
  end

  for (genvar p = 0; p < NUM_LS_PIPES; p++) begin : g_pipe
    // The ISU leaves the port free in the cycle after a recycle announcement
    a_recycle_slot_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lsu_isu_recycle_o[p].valid |=> !isu_ls_issue_i[p].valid);

    a_reject_or_result :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lsu_isu_reject_o[p] |-> !lsu_wb_o[p].valid && !pipe_finish[p].valid);

    // A late store fault takes only a finish bus that its pipe leaves idle
    a_fault_on_idle_bus :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pipe_finish[p].valid |-> lsu_gct_finish_o[p] == pipe_finish[p]);

    // A PTE read, announced four cycles before its A2 with no destination,
    // carries its physical address and asks the MMU nothing
    a_tag_after_translation :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lsu_dcu_tag_o[p].valid |-> mmu_lsu_resp_i[p].valid
      || $past(
        lsu_isu_recycle_o[p].valid && !lsu_isu_recycle_o[p].dst_valid, 4
    ));

    // Every access translates in the load-store mode or as an HLV at SPVP,
    // and only loads check HLVX. The mode may change with a flush, beside
    // the last A0 of the ops it kills.
    logic ctx_ok;
    logic mode_settled;

    assign ctx_ok = ((lsu_mmu_req_o[p].ctx.virt == gct_csr_i.ls_virt)
                     && (lsu_mmu_req_o[p].ctx.priv == gct_csr_i.ls_priv)
                     && !lsu_mmu_req_o[p].ctx.hlvx)
                    || (lsu_mmu_req_o[p].ctx.virt
                        && (lsu_mmu_req_o[p].ctx.priv == (gct_csr_i.spvp ? PRIV_S : PRIV_U)));
    assign mode_settled = !gct_flush_i.valid && !flush_last_q;

    a_mmu_ctx :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lsu_mmu_req_o[p].valid && mode_settled |-> ctx_ok);

    a_hlvx_load :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lsu_mmu_req_o[p].valid && lsu_mmu_req_o[p].ctx.hlvx |-> !lsu_mmu_req_o[p].store);

    // The pipe never stalls, so the op that asked for translation in A0
    // finishes in A3. Outside the guest modes a virtual context marks an
    // HLV, HLVX or HSV.
    logic hyp_req;
    logic hlv_req;
    logic hlvx_req;
    logic hsv_req;
    logic finished_clean;

    assign hyp_req        = lsu_mmu_req_o[p].valid && lsu_mmu_req_o[p].ctx.virt
                            && !gct_csr_i.ls_virt && mode_settled;
    assign hlv_req        = hyp_req && !lsu_mmu_req_o[p].store && !lsu_mmu_req_o[p].ctx.hlvx;
    assign hlvx_req       = hyp_req && lsu_mmu_req_o[p].ctx.hlvx;
    assign hsv_req        = hyp_req && lsu_mmu_req_o[p].store;
    assign finished_clean = lsu_gct_finish_o[p].valid && !lsu_gct_finish_o[p].exc.valid;

    c_hlv_done :
    cover property (@(posedge clk_i) disable iff (!rst_ni) finished_clean && $past(hlv_req, 3));
    c_hlvx_done :
    cover property (@(posedge clk_i) disable iff (!rst_ni) finished_clean && $past(hlvx_req, 3));
    c_hsv_done :
    cover property (@(posedge clk_i) disable iff (!rst_ni) finished_clean && $past(hsv_req, 3));

    a_miss_line_aligned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lsu_dcu_miss_o[p].valid |-> (lsu_dcu_miss_o[p].paddr[LINE_OFF_W-1:0] == '0));

    a_wb_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lsu_wb_o[p].valid |-> !$isunknown(
        lsu_wb_o[p].data
    ));
  end

  // ==========================================================================
  // DRAIN AND OWNERSHIP
  // ==========================================================================
  a_drain_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_dcu_drain_o.valid && !dcu_lsu_drain_ready_i ##1 !dcu_lsu_event_i.valid
      |-> lsu_dcu_drain_o.valid && $stable(
      lsu_dcu_drain_o.paddr
  ) && $stable(
      lsu_dcu_drain_o.data
  ) && $stable(
      lsu_dcu_drain_o.mask
  ));

  a_drain_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_dcu_drain_o.valid |-> (lsu_dcu_drain_o.mask != '0) && !$isunknown(
      lsu_dcu_drain_o
  ));

  a_own_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_dcu_own_o.valid && !dcu_lsu_own_ready_i
      |=> lsu_dcu_own_o.valid && $stable(
      lsu_dcu_own_o.paddr
  ));

  a_own_not_with_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(lsu_dcu_own_o.valid && lsu_dcu_drain_o.valid));

  // ==========================================================================
  // ACCESSES AT THE HEAD
  // ==========================================================================
  // A request is withdrawn only by a flush, which also removes its op
  a_io_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_dcu_io_o.valid && !dcu_lsu_io_ready_i
      |=> gct_flush_i.valid || (lsu_dcu_io_o.valid && $stable(
      lsu_dcu_io_o
  )));

  a_atomic_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_dcu_atomic_o.valid && !dcu_lsu_atomic_ready_i
      |=> gct_flush_i.valid || (lsu_dcu_atomic_o.valid && $stable(
      lsu_dcu_atomic_o
  )));

  a_io_not_in_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gct_flush_i.valid |-> !lsu_dcu_io_o.valid);

  a_one_channel :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(lsu_dcu_io_o.valid && lsu_dcu_atomic_o.valid));

  // The head unit's result never meets an LQ recycle on pipe 0
  a_head_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_recycle.valid |-> !lq_recycle[0].valid);

  a_head_op_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_recycle_op.valid |-> !lq_recycle_op[0].valid);

  // One I/O access in flight: no new request before the answer
  logic io_waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_waiting_q <= 1'b0;
    end else if (lsu_dcu_io_o.valid && dcu_lsu_io_ready_i) begin
      io_waiting_q <= 1'b1;
    end else if (dcu_lsu_io_resp_i.valid) begin
      io_waiting_q <= 1'b0;
    end
  end

  a_io_one_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) io_waiting_q |-> !lsu_dcu_io_o.valid);

  // The GCT must see the side effect before the access can go out
  a_io_side_effect :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_dcu_io_o.valid |-> lsu_gct_side_effect_o);

endmodule

bind enc_lsu enc_lsu_chk u_chk (.*);

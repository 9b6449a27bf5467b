// Formal harness of the completion table: groups complete whole and in order, flushes remove the younger groups.
module enc_gct_formal
  import enc_pkg::*;
  import enc_gct_pkg::*;
(
  input logic                        clk_i,
  input logic [XLEN-1:0]             hart_id_i,
  input logic                        irq_m_ext_i,
  input logic                        irq_s_ext_i,
  input logic                        irq_m_timer_i,
  input logic                        irq_m_soft_i,
  input logic                        irq_s_timer_i,
  input logic                        irq_s_soft_i,
  input logic [63:0]                 time_i,
  input disp_group_t                 idu_dispatch_i,
  input ren_group_t                  map_rename_i,
  input vaddr_t                      fxu_gct_head_pc_i,
  input finish_t [NUM_FX_PIPES-1:0]  fxu_gct_finish_i,
  input finish_t [NUM_LS_PIPES-1:0]  lsu_gct_finish_i,
  input finish_t                     fpu_gct_finish_i,
  input redirect_t                   fxu_redirect_i,
  input order_flush_t                lsu_gct_order_i,
  input logic                        lsu_gct_sq_empty_i,
  input logic                        lsu_gct_side_effect_i,
  input sys_req_t                    fxu_gct_sys_i,
  input xlen_t                       mmu_gct_csr_rdata_i,
  input logic                        mmu_gct_sfence_done_i,
  input logic                        ifu_gct_fence_i_done_i,
  input bus_err_t                    dcu_gct_bus_err_i,
  input hyp_trap_t                   ifu_gct_fetch_htrap_i,
  input sys_resp_t                   csr_sys_i,        // outputs of the CSR file
  input logic                        csr_write_i,
  input logic                        csr_gstage_fence_i,
  input trap_target_e                csr_trap_target_i,
  input csr_bus_t                    csr_mmu_i,
  input vaddr_t                      csr_exc_pc_i,
  input vaddr_t                      csr_irq_pc_i,
  input vaddr_t                      csr_mepc_i,
  input vaddr_t                      csr_sepc_i,
  input logic                        csr_irq_valid_i,
  input logic [4:0]                  csr_irq_code_i,
  input logic                        csr_irq_wake_i,
  input csr_state_t                  csr_state_i,
  input exc_record_t                 exc_record_i,     // oldest-exception record
  input logic                        head_report_i,    // head group's report not yet recorded
  input logic                        watch_i           // follow the group dispatched in this cycle
);

  logic                 rst_n;
  logic                 started_q = 1'b0;
  logic [GCT_IDX_W-1:0] free;
  logic                 empty;
  gct_tag_t             tail;
  gct_tag_t             head;
  sys_resp_t            sys_response;
  csr_bus_t             mmu_csr;
  sfence_t              sfence;
  logic                 fence_i;
  complete_t            complete;
  flush_t               flush;
  csr_state_t           csr;

  // RESET
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end
  assign rst_n = started_q;

  enc_gct u_dut (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_n),
    .boot_addr_i            ('0),
    .hart_id_i              (hart_id_i),
    .irq_m_ext_i            (irq_m_ext_i),
    .irq_s_ext_i            (irq_s_ext_i),
    .irq_m_timer_i          (irq_m_timer_i),
    .irq_m_soft_i           (irq_m_soft_i),
    .irq_s_timer_i          (irq_s_timer_i),
    .irq_s_soft_i           (irq_s_soft_i),
    .time_i                 (time_i),
    .idu_dispatch_i         (idu_dispatch_i),
    .map_rename_i           (map_rename_i),
    .gct_idu_free_o         (free),
    .gct_idu_empty_o        (empty),
    .gct_map_tail_o         (tail),
    .gct_head_o             (head),
    .fxu_gct_head_pc_i      (fxu_gct_head_pc_i),
    .fxu_gct_finish_i       (fxu_gct_finish_i),
    .lsu_gct_finish_i       (lsu_gct_finish_i),
    .fpu_gct_finish_i       (fpu_gct_finish_i),
    .fxu_redirect_i         (fxu_redirect_i),
    .lsu_gct_order_i        (lsu_gct_order_i),
    .lsu_gct_sq_empty_i     (lsu_gct_sq_empty_i),
    .lsu_gct_side_effect_i  (lsu_gct_side_effect_i),
    .fxu_gct_sys_i          (fxu_gct_sys_i),
    .gct_fxu_sys_o          (sys_response),
    .gct_mmu_csr_o          (mmu_csr),
    .mmu_gct_csr_rdata_i    (mmu_gct_csr_rdata_i),
    .gct_mmu_sfence_o       (sfence),
    .mmu_gct_sfence_done_i  (mmu_gct_sfence_done_i),
    .gct_ifu_fence_i_o      (fence_i),
    .ifu_gct_fence_i_done_i (ifu_gct_fence_i_done_i),
    .dcu_gct_bus_err_i      (dcu_gct_bus_err_i),
    .ifu_gct_fetch_htrap_i  (ifu_gct_fetch_htrap_i),
    .gct_complete_o         (complete),
    .gct_flush_o            (flush),
    .gct_csr_o              (csr)
  );

  // EVENTS
  logic     dispatch;
  logic     redirect;
  logic     sys_done;
  finish_t  finish [FINISH_BUSES];

  assign dispatch = idu_dispatch_i.valid;
  assign redirect = fxu_redirect_i.valid && !flush.valid;
  assign sys_done = fxu_gct_sys_i.valid && !sys_response.illegal
                 && !(fxu_gct_sys_i.op inside {SYS_ECALL, SYS_EBREAK});
  assign finish[0] = fxu_gct_finish_i[0];
  assign finish[1] = fxu_gct_finish_i[1];
  assign finish[2] = lsu_gct_finish_i[0];
  assign finish[3] = lsu_gct_finish_i[1];
  assign finish[4] = fpu_gct_finish_i;

  // INPUTS
  // The IDU dispatches only into a free entry and never in a cycle with a
  // flush or a mispredict. Every mispredict tag has its index inside the
  // table, and one that does not meet a flush names a group in flight. The
  // checker asserts both in simulation. Finishes, renames, system ops and
  // the cut-free CSR file and exception record are otherwise unconstrained.
  always_comb begin
    if (dispatch) begin
      assume (free != '0);
      assume (!flush.valid && !fxu_redirect_i.valid);
    end
    if (fxu_redirect_i.valid) begin
      assume (fxu_redirect_i.gct.idx < GCT_IDX_W'(GCT_DEPTH));
    end
    if (redirect) begin
      assume (in_flight(fxu_redirect_i.gct, head, tail));
    end
  end

  // PREVIOUS CYCLE
  logic     past_q = 1'b0;
  gct_tag_t past_head_q;
  gct_tag_t past_tail_q;
  logic     past_dispatch_q;
  logic     past_redirect_q;
  gct_tag_t past_redirect_gct_q;

  always_ff @(posedge clk_i) begin
    past_q              <= rst_n;
    past_head_q         <= head;
    past_tail_q         <= tail;
    past_dispatch_q     <= dispatch;
    past_redirect_q     <= redirect;
    past_redirect_gct_q <= fxu_redirect_i.gct;
  end

  // WATCHED GROUP
  // One dispatched group, chosen freely, with its live slots and the slots
  // that finished, as the interface reports them
  logic             armed_q = 1'b0;
  gct_tag_t         watch_q;
  logic [SLOTS-1:0] live_q;
  logic [SLOTS-1:0] done_q;
  logic [SLOTS-1:0] past_live_q;
  logic [SLOTS-1:0] past_done_q;
  logic             watch_complete;
  logic             watch_gone;

  assign watch_complete = complete.valid && complete.gct == watch_q;
  assign watch_gone     = flush.valid || watch_complete
                       || (redirect && gct_older(fxu_redirect_i.gct, watch_q));

  always_ff @(posedge clk_i) begin
    past_live_q <= live_q;
    past_done_q <= done_q;
    if (rst_n) begin
      if (armed_q) begin
        if (watch_gone) begin
          armed_q <= 1'b0;
        end
        for (int k = 0; k < SLOTS; k++) begin
          for (int b = 0; b < FINISH_BUSES; b++) begin
            if (finish[b].valid && !finish[b].exc.valid && finish[b].gct == watch_q
                && finish[b].slot == SLOT_W'(k)) begin
              done_q[k] <= 1'b1;
            end
          end
          if (sys_done && fxu_gct_sys_i.gct == watch_q && fxu_gct_sys_i.slot == SLOT_W'(k)) begin
            done_q[k] <= 1'b1;
          end
          if (redirect && fxu_redirect_i.gct == watch_q && SLOT_W'(k) > fxu_redirect_i.slot) begin
            live_q[k] <= 1'b0;
          end
        end
      end else if (dispatch && watch_i) begin
        armed_q <= 1'b1;
        watch_q <= tail;
        for (int k = 0; k < SLOTS; k++) begin
          live_q[k] <= idu_dispatch_i.uop[k].valid;
          done_q[k] <= !idu_dispatch_i.uop[k].valid
                    || (idu_dispatch_i.uop[k].fu == FU_NONE && !idu_dispatch_i.uop[k].exc.valid);
        end
      end
    end
  end

  // CHECKS
  always_comb begin
    if (rst_n) begin
      assert (head.idx < GCT_IDX_W'(GCT_DEPTH) && tail.idx < GCT_IDX_W'(GCT_DEPTH));
      assert (!(complete.valid && flush.valid));
    end
    if (rst_n && past_q) begin
      // Completion in order, one group at a time, from a non-empty table
      if (complete.valid) begin
        assert (complete.gct == past_head_q);
        assert (past_head_q != past_tail_q);
        assert (head == gct_next(past_head_q));
      end else begin
        assert (head == past_head_q);
      end

      // A flush empties the table, a mispredict keeps its own group and
      // every older one, and a dispatch adds one group
      if (flush.valid) begin
        assert (tail == head);
      end else if (past_redirect_q) begin
        assert (tail == gct_next(past_redirect_gct_q));
      end else if (past_dispatch_q) begin
        assert (tail == gct_next(past_tail_q));
      end else begin
        assert (tail == past_tail_q);
      end
    end

    // The watched group stays in flight until it completes whole, with the
    // live slots it was dispatched with less those a mispredict trimmed
    if (rst_n && armed_q && !flush.valid) begin
      if (watch_complete) begin
        assert ((past_live_q & ~past_done_q) == '0);
        for (int k = 0; k < SLOTS; k++) begin
          assert (complete.slot[k].live == past_live_q[k]);
        end
      end else begin
        assert (in_flight(watch_q, head, tail));
      end
    end
  end

endmodule

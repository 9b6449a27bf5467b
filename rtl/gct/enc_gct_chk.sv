// Assertions of the completion table, bound into enc_gct.
module enc_gct_chk
  import enc_pkg::*;
  import enc_gct_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  gct_tag_t                   head_q,
  input  gct_tag_t                   tail_q,
  input  logic [GCT_IDX_W-1:0]       free_q,
  input  logic                       dispatch,
  input  logic                       do_complete,
  input  logic                       head_ready,
  input  logic                       complete_valid,
  input  gct_tag_t                   complete_gct,
  input  logic                       flush_valid,
  input  logic                       redirect_valid,
  input  logic                       sys_valid,
  input  logic [11:0]                sys_csr,
  input  logic [11:0]                sys_csr_kept,
  input  logic                       fence_i_req,
  input  logic                       fence_i_done,
  input  logic                       trap_irq,
  input  logic                       last_flush,
  input  logic                       wfi_complete,
  input  logic                       irq_wake,
  input  logic                       head_serial,
  input  logic [SLOTS-1:0]           head_live,
  input  logic [SLOTS-1:0]           head_done,
  // Only the live bits of the completion are read
  /* verilator lint_off UNUSEDSIGNAL */
  input  complete_t                  complete,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                       redirect,
  input  gct_tag_t                   redirect_gct,
  input  logic [SLOT_W-1:0]          redirect_slot,
  input  logic                       dispatch_branch,
  input  logic [SLOT_W-1:0]          dispatch_branch_slot,
  // Only the tag, slot and flags of the finishes are read
  /* verilator lint_off UNUSEDSIGNAL */
  input  finish_t [FINISH_BUSES-1:0] finish,
  /* verilator lint_on UNUSEDSIGNAL */

  // Hypervisor
  input  priv_e                      priv,
  input  logic                       virt,
  input  logic                       refetch_pending,
  input  logic                       trap,
  input  trap_target_e               trap_target,
  input  logic [4:0]                 trap_code,
  input  logic                       mret,
  input  logic [1:0]                 mpp,
  input  logic                       spvp,
  input  logic                       sys_illegal,
  input  logic                       sys_virt_instr,
  input  sys_op_e                    sys_op,
  input  logic [2:0]                 hcounteren,
  input  logic [2:0]                 scounteren,
  // Only the valid, kind and VMID flag of the fence are read
  /* verilator lint_off UNUSEDSIGNAL */
  input  sfence_t                    sfence
  /* verilator lint_on UNUSEDSIGNAL */
);

  // Assertions read rst_ni only to disable themselves
  /* verilator lint_off SYNCASYNCNET */

  // ==========================================================================
  // OCCUPANCY
  // ==========================================================================
  function automatic int unsigned occupancy(gct_tag_t head, gct_tag_t tail);
    if (head.wrap == tail.wrap) return int'(tail.idx) - int'(head.idx);
    return int'(tail.idx) + GCT_DEPTH - int'(head.idx);
  endfunction

  a_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupancy(
      head_q, tail_q
  ) <= GCT_DEPTH && head_q.idx < GCT_IDX_W'(GCT_DEPTH) && tail_q.idx < GCT_IDX_W'(GCT_DEPTH))
  else $error("gct: head or tail out of range");

  a_free_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(free_q) == GCT_DEPTH - int'(occupancy(
      head_q, tail_q
  )))
  else $error("gct: free count disagrees with the pointers");

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch |-> free_q != '0)
  else $error("gct: dispatch into a full table");

  // ==========================================================================
  // COMPLETION
  // ==========================================================================
  a_complete_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) do_complete |-> head_ready)
  else $error("gct: group completed with a live slot unfinished");

  // Flushes never move the head, so every completion names the tag after
  // the one before it
  gct_tag_t last_gct_q;
  logic     last_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_gct_q   <= '0;
      last_valid_q <= 1'b0;
    end else if (complete_valid) begin
      last_gct_q   <= complete_gct;
      last_valid_q <= 1'b1;
    end
  end

  a_complete_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete_valid && last_valid_q |-> complete_gct == gct_next(
      last_gct_q
  ))
  else $error("gct: completions out of order");

  a_complete_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    do_complete |-> (head_live & ~head_done) == '0)
  else $error("gct: group completed with a live slot not done");

  // ==========================================================================
  // POINTER STEPS
  // ==========================================================================
  // The registered outputs of a cycle against the pointers and events of
  // the cycle before
  logic             past_valid_q;
  gct_tag_t         past_head_q;
  gct_tag_t         past_tail_q;
  logic             past_dispatch_q;
  logic             past_redirect_q;
  gct_tag_t         past_redirect_gct_q;
  logic [SLOTS-1:0] past_head_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q        <= 1'b0;
      past_head_q         <= '0;
      past_tail_q         <= '0;
      past_dispatch_q     <= 1'b0;
      past_redirect_q     <= 1'b0;
      past_redirect_gct_q <= '0;
      past_head_live_q    <= '0;
    end else begin
      past_valid_q        <= 1'b1;
      past_head_q         <= head_q;
      past_tail_q         <= tail_q;
      past_dispatch_q     <= dispatch;
      past_redirect_q     <= redirect;
      past_redirect_gct_q <= redirect_gct;
      past_head_live_q    <= head_live;
    end
  end

  logic [SLOTS-1:0] complete_live;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      complete_live[k] = complete.slot[k].live;
    end
  end

  a_complete_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q && complete_valid |->
      complete_gct == past_head_q && past_head_q != past_tail_q
      && head_q == gct_next(
      past_head_q
  ) && complete_live == past_head_live_q)
  else $error("gct: completion is not the head group, whole");

  a_head_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q && !complete_valid |-> head_q == past_head_q)
  else $error("gct: head moved without a completion");

  a_flush_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_valid |-> tail_q == head_q && !complete_valid)
  else $error("gct: flush left a group in flight");

  a_redirect_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q && !flush_valid && past_redirect_q |-> tail_q == gct_next(
      past_redirect_gct_q
  ))
  else $error("gct: mispredict did not keep exactly the groups up to its own");

  a_dispatch_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q && !flush_valid && !past_redirect_q |->
      tail_q == (past_dispatch_q ? gct_next(
      past_tail_q
  ) : past_tail_q))
  else $error("gct: tail moved other than by one dispatch");

  // The completion proof assumes both of the FXU. The index must lie inside
  // the table, because the age compare alone takes one past the last entry
  // once the live range wraps. A mispredict that meets a flush is exempt
  // from the second: its branch was in EX when the flush was decided, and
  // the table, already empty, ignores it.
  a_redirect_in_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    redirect_valid |-> redirect_gct.idx < GCT_IDX_W'(GCT_DEPTH))
  else $error("gct: mispredict tag index %0d past the table", redirect_gct.idx);

  a_redirect_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) redirect |-> in_flight(
      redirect_gct, head_q, tail_q
  ))
  else
    $error(
        "gct: mispredict tag %0d:%0d not between head %0d:%0d and tail %0d:%0d",
        redirect_gct.wrap,
        redirect_gct.idx,
        head_q.wrap,
        head_q.idx,
        tail_q.wrap,
        tail_q.idx
    );

  a_one_flush_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_valid |-> !dispatch || !redirect_valid)
  else $error("gct: flush together with a dispatch and a mispredict");

  // ==========================================================================
  // FP FLAGS OF TRIMMED SLOTS
  // ==========================================================================
  // The table keeps the flags of slots 1 and 2 apart and clears them on a
  // mispredict. That holds only with three slots, a mispredict from the
  // group's own branch and no flag from the branch.
  if (SLOTS != 3) begin : g_slots
    $error("gct: the trimmed flags field assumes three slots a group");
  end

  logic [GCT_DEPTH-1:0]             branch_valid_q;
  logic [GCT_DEPTH-1:0][SLOT_W-1:0] branch_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      branch_valid_q <= '0;
      branch_slot_q  <= '0;
    end else if (dispatch) begin
      branch_valid_q[tail_q.idx] <= dispatch_branch;
      branch_slot_q[tail_q.idx]  <= dispatch_branch_slot;
    end
  end

  a_redirect_own_branch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    redirect |-> branch_valid_q[redirect_gct.idx] && branch_slot_q[redirect_gct.idx] == redirect_slot)
  else $error("gct: mispredict from slot %0d, not the group's branch", redirect_slot);

  for (genvar b = 0; b < FINISH_BUSES; b++) begin : g_branch_flags
    a_branch_no_flags :
    assert property (@(posedge clk_i) disable iff (!rst_ni) finish[b].valid && in_flight(
        finish[b].gct, head_q, tail_q
    ) && branch_valid_q[finish[b].gct.idx] &&
        finish[b].slot == branch_slot_q[finish[b].gct.idx] |-> finish[b].fflags == '0)
    else $error("gct: the branch of a group raised FP flags");
  end

  // ==========================================================================
  // SERIALIZERS
  // ==========================================================================
  a_fence_i_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fence_i_req && !fence_i_done |=> fence_i_req)
  else $error("gct: FENCE.I request dropped before done");

  a_sys_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sys_valid |-> sys_csr == sys_csr_kept)
  else $error("gct: system op address differs from the one dispatched");

  a_sys_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sys_valid |-> occupancy(
      head_q, tail_q
  ) != 0)
  else $error("gct: system op with no group in flight");

  // ==========================================================================
  // INTERRUPTS AND WFI
  // ==========================================================================
  a_irq_not_after_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trap_irq |-> !last_flush)
  else $error("gct: interrupt taken in the cycle after a flush");

  a_irq_not_over_serializer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trap_irq && occupancy(
      head_q, tail_q
  ) != 0 |-> !head_serial)
  else $error("gct: interrupt taken over a serializer at the head");

  a_wfi_woken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wfi_complete |-> irq_wake)
  else $error("gct: WFI completed with no interrupt pending and enabled");

  // ==========================================================================
  // HYPERVISOR
  // ==========================================================================
  logic  hyp_past_valid_q;
  logic  past_virt_q;
  logic  past_spvp_q;
  logic  past_trap_hs_from_host_q;
  logic  past_mret_to_m_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hyp_past_valid_q         <= 1'b0;
      past_virt_q              <= 1'b0;
      past_spvp_q              <= 1'b0;
      past_trap_hs_from_host_q <= 1'b0;
      past_mret_to_m_q         <= 1'b0;
    end else begin
      hyp_past_valid_q         <= 1'b1;
      past_virt_q              <= virt;
      past_spvp_q              <= spvp;
      past_trap_hs_from_host_q <= trap && trap_target == TRAP_HS && !virt;
      past_mret_to_m_q         <= mret && mpp == 2'(PRIV_M);
    end
  end

  // V changes only at a trap, whose flush follows at once, or at a return,
  // whose refetch follows in the next cycle
  a_virt_at_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hyp_past_valid_q && virt != past_virt_q |-> last_flush || refetch_pending)
  else $error("gct: V changed without a flush");

  a_virt_not_m :
  assert property (@(posedge clk_i) disable iff (!rst_ni) virt |-> priv != PRIV_M)
  else $error("gct: V=1 in M mode");

  a_spvp_from_host :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hyp_past_valid_q && past_trap_hs_from_host_q |-> spvp == past_spvp_q)
  else $error("gct: trap into HS from V=0 changed SPVP");

  a_vs_trap_from_guest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trap && trap_target == TRAP_VS |-> virt)
  else $error("gct: trap to VS from V=0");

  a_m_traps_to_m :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trap && priv == PRIV_M |-> trap_target == TRAP_M)
  else $error("gct: trap from M delegated");

  a_mret_to_m_host :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hyp_past_valid_q && past_mret_to_m_q |-> !virt)
  else $error("gct: MRET with MPP = M entered V=1");

  a_virt_instr_in_guest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sys_valid && sys_virt_instr |-> sys_illegal && virt)
  else $error("gct: virtual-instruction verdict outside V=1");

  a_guest_fence_vmid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sfence.valid && sfence.kind == SFENCE_GUEST |-> sfence.has_vmid)
  else $error("gct: guest fence without a VMID");

  // Trap targets from each mode; M, HS and U have no trap to VS, and M none
  // below itself, which the assertions above hold
  logic guest_u;
  logic guest_s;
  logic host_u;
  logic host_s;

  assign guest_u = virt && priv == PRIV_U;
  assign guest_s = virt && priv == PRIV_S;
  assign host_u  = !virt && priv == PRIV_U;
  assign host_s  = !virt && priv == PRIV_S;

  c_trap_m_from_m :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    trap && trap_target == TRAP_M && priv == PRIV_M);
  c_trap_m_from_hs :
  cover property (@(posedge clk_i) disable iff (!rst_ni) trap && trap_target == TRAP_M && host_s);
  c_trap_m_from_u :
  cover property (@(posedge clk_i) disable iff (!rst_ni) trap && trap_target == TRAP_M && host_u);
  c_trap_m_from_vs :
  cover property (@(posedge clk_i) disable iff (!rst_ni) trap && trap_target == TRAP_M && guest_s);
  c_trap_m_from_vu :
  cover property (@(posedge clk_i) disable iff (!rst_ni) trap && trap_target == TRAP_M && guest_u);
  c_trap_hs_from_hs :
  cover property (@(posedge clk_i) disable iff (!rst_ni) trap && trap_target == TRAP_HS && host_s);
  c_trap_hs_from_u :
  cover property (@(posedge clk_i) disable iff (!rst_ni) trap && trap_target == TRAP_HS && host_u);
  c_trap_hs_from_vs :
  cover property (@(posedge clk_i) disable iff (!rst_ni) trap && trap_target == TRAP_HS && guest_s);
  c_trap_hs_from_vu :
  cover property (@(posedge clk_i) disable iff (!rst_ni) trap && trap_target == TRAP_HS && guest_u);
  c_trap_vs_from_vs :
  cover property (@(posedge clk_i) disable iff (!rst_ni) trap && trap_target == TRAP_VS && guest_s);
  c_trap_vs_from_vu :
  cover property (@(posedge clk_i) disable iff (!rst_ni) trap && trap_target == TRAP_VS && guest_u);

  // Virtual-instruction verdicts at the head
  logic       virtual_csr;
  logic       counter;
  logic [1:0] counter_index;

  assign virtual_csr   = sys_valid && sys_virt_instr
                      && sys_op inside {SYS_CSRRW, SYS_CSRRS, SYS_CSRRC, SYS_CSRRWI, SYS_CSRRSI,
                                        SYS_CSRRCI};
  assign counter       = sys_csr inside {CSR_CYCLE, CSR_TIME, CSR_INSTRET};
  assign counter_index = sys_csr[1:0];

  c_virtual_hcsr_in_vs :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    virtual_csr && guest_s && sys_csr[9:8] == 2'd2);
  c_virtual_hcsr_in_vu :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    virtual_csr && guest_u && sys_csr[9:8] == 2'd2);
  c_virtual_scsr_in_vu :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    virtual_csr && guest_u && sys_csr[9:8] == 2'd1);
  c_virtual_hcounteren :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    virtual_csr && counter && !hcounteren[counter_index]);
  c_virtual_scounteren :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    virtual_csr && counter && guest_u && hcounteren[counter_index] && !scounteren[counter_index]);
  c_virtual_satp_vtvm :
  cover property (@(posedge clk_i) disable iff (!rst_ni) virtual_csr && sys_csr == CSR_SATP);

  // VS interrupts taken in VS and VU, with their supervisor codes
  logic vs_irq;

  assign vs_irq = trap && trap_irq && trap_target == TRAP_VS;

  c_vsei_in_vs :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    vs_irq && guest_s && trap_code == 5'(IRQ_SEI));
  c_vssi_in_vs :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    vs_irq && guest_s && trap_code == 5'(IRQ_SSI));
  c_vsti_in_vs :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    vs_irq && guest_s && trap_code == 5'(IRQ_STI));
  c_vsei_in_vu :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    vs_irq && guest_u && trap_code == 5'(IRQ_SEI));
  c_vssi_in_vu :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    vs_irq && guest_u && trap_code == 5'(IRQ_SSI));
  c_vsti_in_vu :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    vs_irq && guest_u && trap_code == 5'(IRQ_STI));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enc_gct enc_gct_chk u_chk (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .head_q         (head_q),
  .tail_q         (tail_q),
  .free_q         (free_q),
  .dispatch       (dispatch),
  .do_complete    (do_complete),
  .head_ready     (u_head.head_ready),
  .complete_valid (gct_complete_o.valid),
  .complete_gct   (gct_complete_o.gct),
  .flush_valid    (gct_flush_o.valid),
  .redirect_valid (fxu_redirect_i.valid),
  .sys_valid      (fxu_gct_sys_i.valid),
  .sys_csr        (fxu_gct_sys_i.csr),
  .sys_csr_kept   (sys_csr_q),
  .fence_i_req    (gct_ifu_fence_i_o),
  .fence_i_done   (ifu_gct_fence_i_done_i),
  .trap_irq       (trap_irq),
  .last_flush     (gct_flush_o.valid),
  .wfi_complete   (do_complete && u_head.head_sys && u_head.sys_op_q == SYS_WFI),
  .irq_wake       (irq_wake),
  .head_serial    (head_entry.serial),
  .head_live      (head_live),
  .head_done      (head_done),
  .complete       (gct_complete_o),
  .redirect       (redirect),
  .redirect_gct   (fxu_redirect_i.gct),
  .redirect_slot  (fxu_redirect_i.slot),
  .dispatch_branch(idu_dispatch_i.br.valid),
  .dispatch_branch_slot(idu_dispatch_i.br.slot),
  .finish         (finish),
  .priv           (gct_csr_o.priv),
  .virt           (gct_csr_o.virt),
  .refetch_pending(u_head.state_q == HEAD_FLUSH),
  .trap           (trap),
  .trap_target    (trap_target),
  .trap_code      (trap_code),
  .mret           (mret),
  .mpp            (u_csr.mpp),
  .spvp           (u_csr.spvp),
  .sys_illegal    (gct_fxu_sys_o.illegal),
  .sys_virt_instr (gct_fxu_sys_o.virt_instr),
  .sys_op         (fxu_gct_sys_i.op),
  .hcounteren     (u_csr.hcounteren),
  .scounteren     (u_csr.scounteren_q),
  .sfence         (gct_mmu_sfence_o)
);

// Head control of the completion table: completion, serializers, traps and refetch flushes.
module enc_gct_head
  import enc_pkg::*;
  import enc_gct_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,

  // HEAD GROUP
  input  gct_tag_t                          head_i,
  input  gct_tag_t                          tail_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  gct_entry_t                        head_entry_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [SLOTS-1:0]                  head_live_i,
  input  logic [SLOTS-1:0]                  head_done_i,
  input  logic                              head_renamed_i,
  input  logic [4:0]                        head_fflags_i,
  input  vaddr_t                            head_pc_i,         // start pc of the head group
  input  exc_record_t                       exc_i,
  input  logic                              head_report_i,     // head group's report not yet in exc_i

  // EVENTS
  input  logic                              dispatch_i,
  input  logic                              redirect_i,
  input  gct_tag_t                          redirect_gct_i,
  input  vaddr_t                            redirect_target_i,
  // Only the taken outcome and target of the FX finishes are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input  finish_t     [NUM_FX_PIPES-1:0]    fx_finish_i,
  input  sys_req_t                          sys_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                              sys_write_i,
  input  logic                              sys_fence_i,       // CSR write that needs a G-stage fence
  input  logic                              virt_i,
  input  logic [VMID_W-1:0]                 vmid_i,            // hgatp.VMID
  // A fetch fault has a guest virtual address whenever V=1, so GVA is not read
  /* verilator lint_off UNUSEDSIGNAL */
  input  hyp_trap_t                         fetch_htrap_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                              sq_empty_i,
  input  logic                              side_effect_i,
  input  logic                              fence_i_done_i,
  input  logic                              sfence_done_i,

  // CSR FILE
  input  logic                              irq_valid_i,
  input  logic [4:0]                        irq_code_i,
  input  logic                              irq_wake_i,
  input  vaddr_t                            irq_pc_i,
  input  vaddr_t                            exc_pc_i,
  input  vaddr_t                            mepc_i,
  input  vaddr_t                            sepc_i,
  output logic                              trap_o,
  output logic                              trap_irq_o,
  output logic [4:0]                        trap_code_o,
  output vaddr_t                            trap_epc_o,
  output xlen_t                             trap_tval_o,
  output hyp_trap_t                         trap_htrap_o,
  output logic                              mret_o,
  output logic                              sret_o,
  output logic [SLOT_W-1:0]                 retire_count_o,
  output logic [4:0]                        retire_fflags_o,
  output logic                              retire_fp_dirty_o,

  // TABLE CONTROL
  output logic                              head_complete_o,   // head group completes this cycle
  output logic                              flush_next_o,      // flush registered this cycle
  output logic                              refetch_o,         // refetch flush in the next cycle

  // BROADCASTS
  output complete_t                         complete_o,
  output flush_t                            flush_o,
  output sfence_t                           sfence_o,
  output logic                              fence_i_o
);

  // ==========================================================================
  // DECLARATIONS
  // ==========================================================================
  // Serializer at the head
  logic                             sys_valid_q;
  gct_tag_t                         sys_gct_q;
  sys_op_e                          sys_op_q;
  logic                             sys_wrote_q;
  logic                             sys_fence_q;
  sfence_t                          sfence_info_q;
  logic                             fence_done_q;
  head_state_e                      state_q;
  head_state_e                      state_d;
  vaddr_t                           next_pc;
  flush_kind_e                      next_kind_q;
  flush_kind_e                      next_kind_d;

  // Outputs
  complete_t                        complete_q;
  complete_t                        complete_d;
  flush_t                           flush_q;
  flush_t                           flush_d;
  logic                             sfence_valid_q;
  logic                             sfence_start;

  // Head view
  vaddr_t                           head_next_pc;
  logic [SLOTS-1:0]                 head_first;
  logic                             head_valid;
  logic                             head_ready;
  logic                             head_sys;
  logic                             head_multi;
  logic                             head_youngest;
  logic                             exc_at_head;
  logic [3:0]                       exc_offset;

  // Events
  logic                             do_complete;
  logic                             fence_done_set;
  logic                             trap;
  logic                             trap_irq;
  logic                             irq_take;
  logic [4:0]                       trap_code;
  vaddr_t                           trap_epc;
  xlen_t                            trap_tval;
  hyp_trap_t                        trap_htrap;
  logic                             guest_page;
  logic                             mret;
  logic                             sret;
  logic [SLOT_W-1:0]                retire_count;
  logic [4:0]                       retire_fflags;
  logic                             retire_fp_dirty;

  // Start pc of the next group when the table is empty
  vaddr_t                           resume_pc_q;
  vaddr_t                           resume_pc_d;
  logic                             target_valid_q;
  logic                             target_valid_d;
  vaddr_t                           target_pc_q;
  vaddr_t                           target_pc_d;

  // ==========================================================================
  // HEAD VIEW
  // ==========================================================================
  assign head_valid    = (head_i != tail_i);
  assign head_youngest = (gct_next(head_i) == tail_i);
  assign head_next_pc  = head_pc_i + VADDR_W'(head_entry_i.length);

  // A mispredict on the head group clears its live bits only at the end of
  // this cycle, so the group waits one cycle rather than complete untrimmed.
  // A late store fault of a finished slot holds it the same way until the
  // fault is in the record.
  assign head_ready  = head_valid && head_renamed_i && ((head_live_i & ~head_done_i) == '0)
                    && !(redirect_i && redirect_gct_i == head_i) && !head_report_i;
  assign head_sys    = sys_valid_q && (sys_gct_q == head_i);
  assign exc_at_head = exc_i.valid && (exc_i.gct == head_i);

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      head_first[k] = head_live_i[k] & head_entry_i.slot[k].first;
    end
  end

  assign head_multi = (head_first != '0) && ((head_first & (head_first - 1'b1)) != '0);

  always_comb begin
    exc_offset = '0;
    for (int k = 0; k < SLOTS; k++) begin
      if (exc_i.slot == SLOT_W'(k)) begin
        exc_offset = head_entry_i.slot[k].pc_offset;
      end
    end
  end

  assign guest_page = exc_i.cause inside {EXC_INSTR_GUEST_PAGE, EXC_LOAD_GUEST_PAGE,
                                          EXC_STORE_GUEST_PAGE};

  // Restart pc after a serializer at the head
  always_comb begin
    next_pc = head_next_pc;
    if (sys_op_q == SYS_MRET) begin
      next_pc = mepc_i;
    end else if (sys_op_q == SYS_SRET) begin
      next_pc = sepc_i;
    end
  end

  // ==========================================================================
  // FENCE REQUEST
  // ==========================================================================
  // SFENCE.VMA in V=1 and HFENCE.VVMA fence the guest entries of the current
  // VMID. HFENCE.GVMA names its VMID in rs2, and a CSR write that turns
  // vsatp or hgatp on or off fences every VMID.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic sfence_t sfence_info(sys_req_t sys, logic csr_fence, logic virt,
                                          logic [VMID_W-1:0] vmid);
    sfence_t info;
    info          = '0;
    info.kind     = SFENCE_HOST;
    info.has_addr = !sys.rs1_zero;
    info.has_asid = !sys.rs2_zero;
    info.vaddr    = sys.operand;
    info.asid     = sys.operand2[ASID_W-1:0];
    info.vmid     = vmid;
    if (csr_fence) begin
      info          = '0;
      info.kind     = SFENCE_GSTAGE;
    end else if (sys.op == SYS_HFENCE_GVMA) begin
      info.kind     = SFENCE_GSTAGE;
      info.has_asid = 1'b0;
      info.asid     = '0;
      info.has_vmid = !sys.rs2_zero;
      info.vmid     = sys.operand2[VMID_W-1:0];
    end else if (sys.op == SYS_HFENCE_VVMA || (sys.op == SYS_SFENCE_VMA && virt)) begin
      info.kind     = SFENCE_GUEST;
      info.has_vmid = 1'b1;
    end
    return info;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // HEAD CONTROL
  // ==========================================================================
  always_comb begin
    do_complete    = 1'b0;
    fence_done_set = 1'b0;
    sfence_start   = 1'b0;
    trap           = 1'b0;
    trap_irq       = 1'b0;
    trap_code      = '0;
    irq_take       = 1'b0;
    trap_epc       = head_valid ? head_pc_i : resume_pc_q;
    trap_tval      = '0;
    trap_htrap     = '0;
    mret           = 1'b0;
    sret           = 1'b0;
    flush_d        = '0;
    state_d        = state_q;
    next_kind_d    = next_kind_q;

    case (state_q)
      HEAD_RUN: begin
        // Refetch kind of a serializer at the head, kept whatever follows
        next_kind_d = (sys_op_q inside {SYS_MRET, SYS_SRET}) ? FLUSH_XRET : FLUSH_REFETCH;

        // Interrupt before the head group, or at the resume pc of an empty
        // table. A serializer at the head may already have written a CSR or
        // sent an atomic access, so the interrupt waits for its completion.
        // The cycle after a flush takes none, because the selected interrupt
        // still reflects the privilege and enables before the trap or return.
        if (head_valid) begin
          irq_take = irq_valid_i && head_renamed_i && !side_effect_i && !head_entry_i.serial;
        end else begin
          irq_take = irq_valid_i;
        end
        irq_take = irq_take && !flush_q.valid;

        if (irq_take) begin
          trap      = 1'b1;
          trap_irq  = 1'b1;
          trap_code = irq_code_i;
        end else if (exc_at_head && head_renamed_i) begin
          if (exc_i.cause == EXC_FLUSH_ORDER) begin
            flush_d.valid  = 1'b1;
            flush_d.kind   = FLUSH_ORDER;
            flush_d.pc     = head_pc_i;
            flush_d.scalar = exc_i.scalar;
          end else if (head_multi) begin
            flush_d.valid  = 1'b1;
            flush_d.kind   = FLUSH_SCALAR;
            flush_d.pc     = head_pc_i;
            flush_d.scalar = 1'b1;
          end else begin
            trap      = 1'b1;
            trap_code = 5'(exc_i.cause);
            trap_epc  = head_pc_i + VADDR_W'(exc_offset);
            trap_tval = exc_i.tval_is_pc ? trap_epc + (exc_i.tval_hi ? 64'd2 : 64'd0) : exc_i.tval;

            // Guest trap values. A fetch fault or breakpoint has a guest
            // virtual address in V=1; a fetch guest-page fault takes its
            // address from the IFU, the others from the record.
            trap_htrap.gva = exc_i.tval_is_pc ? virt_i : exc_i.htrap.gva;
            if (guest_page) begin
              trap_htrap.pte_read  = (exc_i.cause == EXC_INSTR_GUEST_PAGE) ? fetch_htrap_i.pte_read
                                                                        : exc_i.htrap.pte_read;
              trap_htrap.gpa_shift = (exc_i.cause == EXC_INSTR_GUEST_PAGE) ? fetch_htrap_i.gpa_shift
                                                                        : exc_i.htrap.gpa_shift;
            end
          end
        end else if (head_ready && head_sys) begin
          case (sys_op_q)
            SYS_FENCE: begin
              do_complete = sq_empty_i;
            end
            SYS_FENCE_I, SYS_SFENCE_VMA, SYS_HFENCE_VVMA, SYS_HFENCE_GVMA: begin
              if (fence_done_q) begin
                do_complete = 1'b1;
                state_d     = HEAD_FLUSH;
              end else if (sq_empty_i) begin
                state_d      = (sys_op_q == SYS_FENCE_I) ? HEAD_FENCE_I : HEAD_SFENCE;
                sfence_start = (sys_op_q != SYS_FENCE_I);
              end
            end
            SYS_MRET, SYS_SRET: begin
              do_complete = 1'b1;
              mret        = (sys_op_q == SYS_MRET);
              sret        = (sys_op_q == SYS_SRET);
              state_d     = HEAD_FLUSH;
            end
            SYS_WFI: begin
              // Woken by any interrupt pending and enabled in mie, whatever
              // the global enables. A taken one follows at the next pc.
              do_complete = irq_wake_i;
            end
            SYS_CSRRW, SYS_CSRRS, SYS_CSRRC, SYS_CSRRWI, SYS_CSRRSI, SYS_CSRRCI: begin
              // A write that turns vsatp or hgatp on or off fences every
              // VMID first, as SFENCE.VMA does
              if (sys_fence_q && !fence_done_q) begin
                if (sq_empty_i) begin
                  state_d      = HEAD_SFENCE;
                  sfence_start = 1'b1;
                end
              end else begin
                do_complete = 1'b1;
                if (sys_wrote_q) begin
                  state_d = HEAD_FLUSH;
                end
              end
            end
            default: begin
              do_complete = 1'b1;
            end
          endcase
        end else if (head_ready) begin
          do_complete = 1'b1;
        end

        if (trap) begin
          flush_d.valid = 1'b1;
          flush_d.kind  = FLUSH_TRAP;
          flush_d.pc    = trap_irq ? irq_pc_i : exc_pc_i;
        end
      end

      HEAD_FENCE_I: begin
        if (fence_i_done_i) begin
          fence_done_set = 1'b1;
          state_d        = HEAD_RUN;
        end
      end

      HEAD_SFENCE: begin
        if (sfence_done_i) begin
          fence_done_set = 1'b1;
          state_d        = HEAD_RUN;
        end
      end

      default: begin
        // Refetch after the serializer completed in the cycle before
        flush_d.valid = 1'b1;
        flush_d.kind  = next_kind_q;
        flush_d.pc    = resume_pc_q;
        state_d       = HEAD_RUN;
      end
    endcase
  end

  // ==========================================================================
  // COMPLETION
  // ==========================================================================
  always_comb begin
    complete_d       = '0;
    retire_count     = '0;
    retire_fflags    = '0;
    retire_fp_dirty  = 1'b0;
    complete_d.valid      = do_complete;
    complete_d.gct        = head_i;
    complete_d.start_pc   = head_pc_i;
    complete_d.has_branch = head_entry_i.has_branch;
    complete_d.bq_id      = head_entry_i.bq_id;
    for (int k = 0; k < SLOTS; k++) begin
      complete_d.slot[k].live      = head_live_i[k];
      complete_d.slot[k].first     = head_entry_i.slot[k].first;
      complete_d.slot[k].pc_offset = head_entry_i.slot[k].pc_offset;
      complete_d.slot[k].rvc       = head_entry_i.slot[k].rvc;
      complete_d.slot[k].dst_valid = head_entry_i.slot[k].dst_valid;
      complete_d.slot[k].dst       = head_entry_i.slot[k].dst;
      complete_d.slot[k].pdst      = head_entry_i.slot[k].pdst;
      complete_d.slot[k].is_load   = head_entry_i.slot[k].is_load;
      complete_d.slot[k].is_store  = head_entry_i.slot[k].is_store;
      if (head_live_i[k] && head_entry_i.slot[k].is_load) begin
        complete_d.n_loads = complete_d.n_loads + 1'b1;
      end
      if (head_live_i[k] && head_entry_i.slot[k].is_store) begin
        complete_d.n_stores = complete_d.n_stores + 1'b1;
      end
      if (do_complete && head_first[k]) begin
        retire_count = retire_count + 1'b1;
      end
      if (head_live_i[k] && head_entry_i.slot[k].dst_valid && head_entry_i.slot[k].dst.is_fp) begin
        retire_fp_dirty = do_complete;
      end
    end
    if (do_complete) begin
      retire_fflags = head_fflags_i;
      if (retire_fflags != '0) begin
        retire_fp_dirty = 1'b1;
      end
    end
  end

  // ==========================================================================
  // RESUME PC
  // ==========================================================================
  // The youngest group's successor is its taken target when a branch of it
  // finished taken or a mispredict made it the youngest, else the pc after it
  always_comb begin
    target_valid_d = target_valid_q;
    target_pc_d    = target_pc_q;
    for (int p = 0; p < NUM_FX_PIPES; p++) begin
      if (fx_finish_i[p].valid && fx_finish_i[p].taken && !fx_finish_i[p].exc.valid && gct_next(
              fx_finish_i[p].gct
          ) == tail_i && in_flight(
              fx_finish_i[p].gct, head_i, tail_i
          )) begin
        target_valid_d = 1'b1;
        target_pc_d    = fx_finish_i[p].next_pc;
      end
    end
    if (dispatch_i) begin
      target_valid_d = 1'b0;
    end
    if (redirect_i) begin
      target_valid_d = 1'b1;
      target_pc_d    = redirect_target_i;
    end
    if (flush_d.valid) begin
      target_valid_d = 1'b0;
    end
  end

  always_comb begin
    resume_pc_d = resume_pc_q;
    if (do_complete && head_sys) begin
      resume_pc_d = next_pc;
    end else if (do_complete) begin
      resume_pc_d = (head_youngest && target_valid_q) ? target_pc_q : head_next_pc;
    end
    if (flush_d.valid) begin
      resume_pc_d = flush_d.pc;
    end
  end

  // ==========================================================================
  // REGISTERS
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sys_valid_q   <= 1'b0;
      sys_gct_q     <= '0;
      sys_op_q      <= SYS_FENCE;
      sys_wrote_q   <= 1'b0;
      sys_fence_q   <= 1'b0;
      sfence_info_q <= '0;
      fence_done_q  <= 1'b0;
      state_q       <= HEAD_RUN;
      next_kind_q   <= FLUSH_REFETCH;
      complete_q    <= '0;
      flush_q       <= '0;
      sfence_valid_q <= 1'b0;
      // Every way to enable an interrupt completes a serializer first, which
      // sets the resume pc, so its reset value is never used
      resume_pc_q    <= '0;
      target_valid_q <= 1'b0;
      target_pc_q    <= '0;
    end else begin
      resume_pc_q    <= resume_pc_d;
      target_valid_q <= target_valid_d;
      target_pc_q    <= target_pc_d;
      state_q     <= state_d;
      next_kind_q <= next_kind_d;
      // Idle cycles carry zeros, so no field read by the units is unknown
      complete_q  <= complete_d.valid ? complete_d : '0;
      flush_q     <= flush_d;

      // Serializer state of the head group
      if (sys_i.valid) begin
        sys_valid_q            <= 1'b1;
        sys_gct_q              <= sys_i.gct;
        sys_op_q               <= sys_i.op;
        sys_wrote_q            <= sys_write_i;
        sys_fence_q            <= sys_fence_i;
        sfence_info_q          <= sfence_info(sys_i, sys_fence_i, virt_i, vmid_i);
        fence_done_q           <= 1'b0;
      end else if ((do_complete && head_sys) || flush_d.valid) begin
        sys_valid_q  <= 1'b0;
        fence_done_q <= 1'b0;
      end else if (fence_done_set) begin
        fence_done_q <= 1'b1;
      end

      sfence_valid_q <= sfence_start;
    end
  end

  // ==========================================================================
  // OUTPUTS
  // ==========================================================================
  assign head_complete_o   = do_complete;
  assign flush_next_o      = flush_d.valid;
  assign refetch_o         = (state_d == HEAD_FLUSH);
  assign trap_o            = trap;
  assign trap_irq_o        = trap_irq;
  assign trap_code_o       = trap_code;
  assign trap_epc_o        = trap_epc;
  assign trap_tval_o       = trap_tval;
  assign trap_htrap_o      = trap_htrap;
  assign mret_o            = mret;
  assign sret_o            = sret;
  assign retire_count_o    = retire_count;
  assign retire_fflags_o   = retire_fflags;
  assign retire_fp_dirty_o = retire_fp_dirty;
  assign complete_o        = complete_q;
  assign flush_o           = flush_q;
  // The fence fields stay in sfence_info_q from the op's EX until after its
  // request, because no other serializer can be in flight
  always_comb begin
    sfence_o       = sfence_info_q;
    sfence_o.valid = sfence_valid_q;
  end
  assign fence_i_o = (state_q == HEAD_FENCE_I);

endmodule

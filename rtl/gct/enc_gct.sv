// Global completion table: in-order group completion, flushes, traps and serializers.
module enc_gct
  import enc_pkg::*;
  import enc_gct_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,

  // CONFIGURATION, INTERRUPTS AND TIME
  // Fetch starts at the boot address on its own; the table needs no pc then
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [XLEN-1:0]                   boot_addr_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [XLEN-1:0]                   hart_id_i,
  input  logic                              irq_m_ext_i,
  input  logic                              irq_s_ext_i,
  input  logic                              irq_m_timer_i,
  input  logic                              irq_m_soft_i,
  input  logic                              irq_s_timer_i,
  input  logic                              irq_s_soft_i,
  input  logic [63:0]                       time_i,

  // DISPATCH AND RENAME
  // Only the fields the table keeps are read from the group and its rename
  /* verilator lint_off UNUSEDSIGNAL */
  input  disp_group_t                       idu_dispatch_i,
  input  ren_group_t                        map_rename_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [GCT_IDX_W-1:0]              gct_idu_free_o,
  output logic                              gct_idu_empty_o,
  output gct_tag_t                          gct_map_tail_o,
  output gct_tag_t                          gct_head_o,
  input  vaddr_t                            fxu_gct_head_pc_i,  // start pc of the head group

  // FINISH AND FLUSH REQUESTS
  // Branch outcome fields of finishes and redirects serve other units
  /* verilator lint_off UNUSEDSIGNAL */
  input  finish_t [NUM_FX_PIPES-1:0]        fxu_gct_finish_i,
  input  finish_t [NUM_LS_PIPES-1:0]        lsu_gct_finish_i,
  input  finish_t                           fpu_gct_finish_i,
  input  redirect_t                         fxu_redirect_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  order_flush_t                      lsu_gct_order_i,
  input  logic                              lsu_gct_sq_empty_i,
  input  logic                              lsu_gct_side_effect_i,

  // SYSTEM OPS
  input  sys_req_t                          fxu_gct_sys_i,
  output sys_resp_t                         gct_fxu_sys_o,
  output csr_bus_t                          gct_mmu_csr_o,
  input  xlen_t                             mmu_gct_csr_rdata_i,
  output sfence_t                           gct_mmu_sfence_o,
  input  logic                              mmu_gct_sfence_done_i,
  output logic                              gct_ifu_fence_i_o,
  input  logic                              ifu_gct_fence_i_done_i,
  input  bus_err_t                          dcu_gct_bus_err_i,

  // BROADCASTS
  output complete_t                         gct_complete_o,
  output flush_t                            gct_flush_o,
  output csr_state_t                        gct_csr_o
);

  // ==========================================================================
  // DECLARATIONS
  // ==========================================================================
  // Table
  gct_entry_t                       entry_q [GCT_DEPTH];
  logic [GCT_DEPTH-1:0][SLOTS-1:0]  live_q;
  logic [GCT_DEPTH-1:0][SLOTS-1:0]  done_q;
  logic [GCT_DEPTH-1:0]             renamed_q;
  logic [GCT_DEPTH-1:0][4:0]        fflags_q;
  logic [GCT_DEPTH-1:0][SLOTS-1:0]  live_d;
  logic [GCT_DEPTH-1:0][SLOTS-1:0]  done_d;
  logic [GCT_DEPTH-1:0]             renamed_d;
  logic [GCT_DEPTH-1:0][4:0]        fflags_d;
  gct_tag_t                         head_q;
  gct_tag_t                         tail_q;
  gct_tag_t                         head_d;
  gct_tag_t                         tail_d;
  logic [GCT_IDX_W-1:0]             free_q;
  logic                             empty_q;

  // Oldest exception
  exc_record_t                      exc_q;
  exc_record_t                      sys_report;

  // Serializer at the head
  logic                             sys_valid_q;
  logic [11:0]                      sys_csr_q;
  logic [4:0]                       sys_rs1_q;     // register fields of a CSR access,
  logic [4:0]                       sys_rd_q;      // for the tval of an illegal one
  logic [2:0]                       sys_funct3;
  gct_tag_t                         sys_gct_q;
  sys_op_e                          sys_op_q;
  logic                             sys_wrote_q;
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
  sfence_t                          sfence_q;
  logic                             sfence_start;

  // Head view
  gct_entry_t                       head_entry;
  vaddr_t                           head_pc;
  vaddr_t                           head_next_pc;
  logic [SLOTS-1:0]                 head_live;
  logic [SLOTS-1:0]                 head_done;
  logic                             head_renamed;
  logic [4:0]                       head_fflags;
  logic [SLOTS-1:0]                 head_first;
  logic                             head_valid;
  logic                             head_ready;
  logic                             head_sys;
  logic                             head_multi;
  logic                             head_youngest;
  logic                             exc_at_head;
  logic [3:0]                       exc_offset;

  // Events
  finish_t                          finish [FINISH_BUSES];
  logic                             dispatch;
  logic                             redirect;
  logic                             do_complete;
  logic                             fence_done_set;
  logic                             trap;
  logic                             trap_irq;
  logic                             irq_take;
  logic [4:0]                       trap_code;
  vaddr_t                           trap_epc;
  xlen_t                            trap_tval;
  logic                             mret;
  logic                             sret;
  logic                             sys_traps;

  // CSR file
  logic                             sys_write;
  vaddr_t                           exc_pc;
  vaddr_t                           irq_pc;
  vaddr_t                           mepc;
  vaddr_t                           sepc;
  logic                             irq_valid;
  logic [4:0]                       irq_code;
  logic                             irq_wake;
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
  // INPUT EVENTS
  // ==========================================================================
  assign finish[0] = fxu_gct_finish_i[0];
  assign finish[1] = fxu_gct_finish_i[1];
  assign finish[2] = lsu_gct_finish_i[0];
  assign finish[3] = lsu_gct_finish_i[1];
  assign finish[4] = fpu_gct_finish_i;

  // A flush in the same cycle has already emptied the table, so it wins
  assign redirect = fxu_redirect_i.valid & ~flush_q.valid;

  // System op in EX that ends in a trap
  assign sys_traps = fxu_gct_sys_i.valid && in_flight(fxu_gct_sys_i.gct, head_q, tail_q)
                  && (gct_fxu_sys_o.illegal || fxu_gct_sys_i.op inside {SYS_ECALL, SYS_EBREAK});
  assign dispatch = idu_dispatch_i.valid & ~redirect & ~flush_q.valid;

  // ==========================================================================
  // HEAD VIEW
  // ==========================================================================
  // Head entry select, written out so no index past the table is read
  always_comb begin
    head_entry   = entry_q[0];
    head_live    = live_q[0];
    head_done    = done_q[0];
    head_renamed = renamed_q[0];
    head_fflags  = fflags_q[0];
    for (int e = 1; e < GCT_DEPTH; e++) begin
      if (head_q.idx == GCT_IDX_W'(e)) begin
        head_entry   = entry_q[e];
        head_live    = live_q[e];
        head_done    = done_q[e];
        head_renamed = renamed_q[e];
        head_fflags  = fflags_q[e];
      end
    end
  end

  assign head_valid    = (head_q != tail_q);
  assign head_youngest = (gct_next(head_q) == tail_q);

  // The FXU's PC table holds the start pc of every renamed group
  assign head_pc      = fxu_gct_head_pc_i;
  assign head_next_pc = head_pc + VADDR_W'(head_entry.length);

  // A mispredict on the head group clears its live bits only at the end of
  // this cycle, so the group waits one cycle rather than complete untrimmed
  assign head_ready  = head_valid && head_renamed && ((head_live & ~head_done) == '0)
                    && !(redirect && fxu_redirect_i.gct == head_q);
  assign head_sys    = sys_valid_q && (sys_gct_q == head_q);
  assign exc_at_head = exc_q.valid && (exc_q.gct == head_q);

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      head_first[k] = head_live[k] & head_entry.slot[k].first;
    end
  end

  assign head_multi = (head_first != '0) && ((head_first & (head_first - 1'b1)) != '0);

  always_comb begin
    exc_offset = '0;
    for (int k = 0; k < SLOTS; k++) begin
      if (exc_q.slot == SLOT_W'(k)) begin
        exc_offset = head_entry.slot[k].pc_offset;
      end
    end
  end

  // Restart pc after a serializer at the head
  always_comb begin
    next_pc = head_next_pc;
    if (sys_op_q == SYS_MRET) begin
      next_pc = mepc;
    end else if (sys_op_q == SYS_SRET) begin
      next_pc = sepc;
    end
  end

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
    trap_epc       = head_valid ? head_pc : resume_pc_q;
    trap_tval      = '0;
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
          irq_take = irq_valid && head_renamed && !lsu_gct_side_effect_i && !head_entry.serial;
        end else begin
          irq_take = irq_valid;
        end
        irq_take = irq_take && !flush_q.valid;

        if (irq_take) begin
          trap      = 1'b1;
          trap_irq  = 1'b1;
          trap_code = irq_code;
        end else if (exc_at_head && head_renamed) begin
          if (exc_q.cause == EXC_FLUSH_ORDER) begin
            flush_d.valid  = 1'b1;
            flush_d.kind   = FLUSH_ORDER;
            flush_d.pc     = head_pc;
            flush_d.scalar = exc_q.scalar;
          end else if (head_multi) begin
            flush_d.valid  = 1'b1;
            flush_d.kind   = FLUSH_SCALAR;
            flush_d.pc     = head_pc;
            flush_d.scalar = 1'b1;
          end else begin
            trap      = 1'b1;
            trap_code = 5'(exc_q.cause);
            trap_epc  = head_pc + VADDR_W'(exc_offset);
            trap_tval = exc_q.tval_is_pc ? trap_epc + (exc_q.tval_hi ? 64'd2 : 64'd0) : exc_q.tval;
          end
        end else if (head_ready && head_sys) begin
          case (sys_op_q)
            SYS_FENCE: begin
              do_complete = lsu_gct_sq_empty_i;
            end
            SYS_FENCE_I, SYS_SFENCE_VMA: begin
              if (fence_done_q) begin
                do_complete = 1'b1;
                state_d     = HEAD_FLUSH;
              end else if (lsu_gct_sq_empty_i) begin
                state_d      = (sys_op_q == SYS_FENCE_I) ? HEAD_FENCE_I : HEAD_SFENCE;
                sfence_start = (sys_op_q == SYS_SFENCE_VMA);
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
              do_complete = irq_wake;
            end
            SYS_CSRRW, SYS_CSRRS, SYS_CSRRC, SYS_CSRRWI, SYS_CSRRSI, SYS_CSRRCI: begin
              do_complete = 1'b1;
              if (sys_wrote_q) begin
                state_d = HEAD_FLUSH;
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
          flush_d.pc    = trap_irq ? irq_pc : exc_pc;
        end
      end

      HEAD_FENCE_I: begin
        if (ifu_gct_fence_i_done_i) begin
          fence_done_set = 1'b1;
          state_d        = HEAD_RUN;
        end
      end

      HEAD_SFENCE: begin
        if (mmu_gct_sfence_done_i) begin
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
    complete_d.gct        = head_q;
    complete_d.start_pc   = head_pc;
    complete_d.has_branch = head_entry.has_branch;
    complete_d.bq_id      = head_entry.bq_id;
    for (int k = 0; k < SLOTS; k++) begin
      complete_d.slot[k].live      = head_live[k];
      complete_d.slot[k].first     = head_entry.slot[k].first;
      complete_d.slot[k].pc_offset = head_entry.slot[k].pc_offset;
      complete_d.slot[k].rvc       = head_entry.slot[k].rvc;
      complete_d.slot[k].dst_valid = head_entry.slot[k].dst_valid;
      complete_d.slot[k].dst       = head_entry.slot[k].dst;
      complete_d.slot[k].pdst      = head_entry.slot[k].pdst;
      complete_d.slot[k].is_load   = head_entry.slot[k].is_load;
      complete_d.slot[k].is_store  = head_entry.slot[k].is_store;
      if (head_live[k] && head_entry.slot[k].is_load) begin
        complete_d.n_loads = complete_d.n_loads + 1'b1;
      end
      if (head_live[k] && head_entry.slot[k].is_store) begin
        complete_d.n_stores = complete_d.n_stores + 1'b1;
      end
      if (do_complete && head_first[k]) begin
        retire_count = retire_count + 1'b1;
      end
      if (head_live[k] && head_entry.slot[k].dst_valid && head_entry.slot[k].dst.is_fp) begin
        retire_fp_dirty = do_complete;
      end
    end
    if (do_complete) begin
      retire_fflags = head_fflags;
      if (retire_fflags != '0) begin
        retire_fp_dirty = 1'b1;
      end
    end
  end

  // ==========================================================================
  // TABLE UPDATE
  // ==========================================================================
  always_comb begin
    live_d    = live_q;
    done_d    = done_q;
    renamed_d = renamed_q;
    fflags_d  = fflags_q;

    // Finishes
    for (int b = 0; b < FINISH_BUSES; b++) begin
      for (int e = 0; e < GCT_DEPTH; e++) begin
        for (int k = 0; k < SLOTS; k++) begin
          if (finish[b].valid && !finish[b].exc.valid && finish[b].gct.idx == GCT_IDX_W'(e)
              && finish[b].slot == SLOT_W'(k) && in_flight(
                  finish[b].gct, head_q, tail_q
              )) begin
            done_d[e][k] = 1'b1;
          end
        end
      end
    end
    for (int e = 0; e < GCT_DEPTH; e++) begin
      for (int k = 0; k < SLOTS; k++) begin
        if (fxu_gct_sys_i.valid && !sys_traps && fxu_gct_sys_i.gct.idx == GCT_IDX_W'(e)
            && fxu_gct_sys_i.slot == SLOT_W'(k)
            && in_flight(
                fxu_gct_sys_i.gct, head_q, tail_q
            )) begin
          done_d[e][k] = 1'b1;
        end
      end
    end

    // Rename results
    if (map_rename_i.valid) begin
      renamed_d[map_rename_i.gct.idx] = 1'b1;
    end

    // Mispredict trims the branch's own group
    if (redirect) begin
      for (int k = 0; k < SLOTS; k++) begin
        if (SLOT_W'(k) > fxu_redirect_i.slot) begin
          live_d[fxu_redirect_i.gct.idx][k] = 1'b0;
        end
      end
    end

    // Flags accrue only from slots still live after this cycle's trim
    for (int b = 0; b < FINISH_BUSES; b++) begin
      for (int e = 0; e < GCT_DEPTH; e++) begin
        for (int k = 0; k < SLOTS; k++) begin
          if (finish[b].valid && !finish[b].exc.valid && finish[b].gct.idx == GCT_IDX_W'(e)
              && finish[b].slot == SLOT_W'(k) && in_flight(
                  finish[b].gct, head_q, tail_q
              ) && live_d[e][k]) begin
            fflags_d[e] = fflags_d[e] | finish[b].fflags;
          end
        end
      end
    end

    // Allocation; ops without execution and exception finish at dispatch
    if (dispatch) begin
      renamed_d[tail_q.idx] = 1'b0;
      fflags_d[tail_q.idx]  = '0;
      for (int k = 0; k < SLOTS; k++) begin
        live_d[tail_q.idx][k] = idu_dispatch_i.uop[k].valid;
        done_d[tail_q.idx][k] = !idu_dispatch_i.uop[k].valid
                             || (idu_dispatch_i.uop[k].fu == FU_NONE
                                 && !idu_dispatch_i.uop[k].exc.valid);
      end
    end
  end

  // Pointers
  always_comb begin
    head_d = do_complete ? gct_next(head_q) : head_q;
    tail_d = tail_q;
    if (dispatch) begin
      tail_d = gct_next(tail_q);
    end
    if (redirect) begin
      tail_d = gct_next(fxu_redirect_i.gct);
    end
    if (flush_d.valid) begin
      tail_d = head_d;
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
      if (fxu_gct_finish_i[p].valid && fxu_gct_finish_i[p].taken && !fxu_gct_finish_i[p].exc.valid
          && gct_next(
              fxu_gct_finish_i[p].gct
          ) == tail_q && in_flight(
              fxu_gct_finish_i[p].gct, head_q, tail_q
          )) begin
        target_valid_d = 1'b1;
        target_pc_d    = fxu_gct_finish_i[p].next_pc;
      end
    end
    if (dispatch) begin
      target_valid_d = 1'b0;
    end
    if (redirect) begin
      target_valid_d = 1'b1;
      target_pc_d    = fxu_redirect_i.target;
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
  // OLDEST EXCEPTION
  // ==========================================================================
  localparam logic [6:0] OPCODE_SYSTEM = 7'h73;

  always_comb begin
    case (fxu_gct_sys_i.op)
      SYS_CSRRW:  sys_funct3 = 3'd1;
      SYS_CSRRS:  sys_funct3 = 3'd2;
      SYS_CSRRC:  sys_funct3 = 3'd3;
      SYS_CSRRWI: sys_funct3 = 3'd5;
      SYS_CSRRSI: sys_funct3 = 3'd6;
      SYS_CSRRCI: sys_funct3 = 3'd7;
      default:    sys_funct3 = 3'd0;
    endcase
  end

  always_comb begin
    sys_report       = '0;
    sys_report.valid = sys_traps;
    sys_report.gct   = fxu_gct_sys_i.gct;
    sys_report.slot  = fxu_gct_sys_i.slot;
    if (gct_fxu_sys_o.illegal) begin
      // Only CSR accesses are found illegal here; the decoder takes the rest
      sys_report.cause = EXC_ILLEGAL;
      sys_report.tval  = XLEN'({sys_csr_q, sys_rs1_q, sys_funct3, sys_rd_q, OPCODE_SYSTEM});
    end else if (fxu_gct_sys_i.op == SYS_ECALL) begin
      sys_report.cause = exc_cause_e'(5'(EXC_ECALL_U) + 5'(gct_csr_o.priv));
    end else begin
      sys_report.cause      = EXC_BREAKPOINT;
      sys_report.tval_is_pc = 1'b1;
    end
  end

  enc_gct_exc u_exc (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .head_i           (head_q),
    .tail_i           (tail_q),
    .live_i           (live_q),
    .finish_i         ({fpu_gct_finish_i, lsu_gct_finish_i, fxu_gct_finish_i}),
    .sys_report_i     (sys_report),
    .order_i          (lsu_gct_order_i),
    .dispatch_i       (dispatch),
    .dispatch_group_i (idu_dispatch_i),
    .redirect_i       (fxu_redirect_i),
    .flush_i          (flush_d.valid),
    .exc_o            (exc_q)
  );

  // ==========================================================================
  // CSR FILE
  // ==========================================================================
  enc_gct_csr u_csr (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .hart_id_i      (hart_id_i),
    .time_i         (time_i),
    .irq_m_ext_i    (irq_m_ext_i),
    .irq_s_ext_i    (irq_s_ext_i),
    .irq_m_timer_i  (irq_m_timer_i),
    .irq_m_soft_i   (irq_m_soft_i),
    .irq_s_timer_i  (irq_s_timer_i),
    .irq_s_soft_i   (irq_s_soft_i),
    .bus_err_i      (dcu_gct_bus_err_i),
    .csr_addr_i     (sys_csr_q),
    .sys_i          (fxu_gct_sys_i),
    .sys_o          (gct_fxu_sys_o),
    .sys_write_o    (sys_write),
    .mmu_csr_o      (gct_mmu_csr_o),
    .mmu_rdata_i    (mmu_gct_csr_rdata_i),
    .trap_i         (trap),
    .trap_irq_i     (trap_irq),
    .trap_code_i    (trap_code),
    .trap_epc_i     (trap_epc),
    .trap_tval_i    (trap_tval),
    .exc_code_i     (4'(exc_q.cause)),
    .exc_pc_o       (exc_pc),
    .irq_pc_o       (irq_pc),
    .mret_i         (mret),
    .sret_i         (sret),
    .mepc_o         (mepc),
    .sepc_o         (sepc),
    .retire_count_i (retire_count),
    .fflags_i       (retire_fflags),
    .fp_dirty_i     (retire_fp_dirty),
    .irq_valid_o    (irq_valid),
    .irq_code_o     (irq_code),
    .irq_wake_o     (irq_wake),
    .csr_o          (gct_csr_o)
  );

  // ==========================================================================
  // REGISTERS
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q        <= '0;
      done_q        <= '0;
      renamed_q     <= '0;
      fflags_q      <= '0;
      head_q        <= '0;
      tail_q        <= '0;
      free_q        <= GCT_IDX_W'(GCT_DEPTH);
      empty_q       <= 1'b1;
      sys_valid_q   <= 1'b0;
      sys_gct_q     <= '0;
      sys_op_q      <= SYS_FENCE;
      sys_wrote_q   <= 1'b0;
      sfence_info_q <= '0;
      fence_done_q  <= 1'b0;
      state_q       <= HEAD_RUN;
      next_kind_q   <= FLUSH_REFETCH;
      complete_q    <= '0;
      flush_q       <= '0;
      sfence_q      <= '0;
      // Every way to enable an interrupt completes a serializer first, which
      // sets the resume pc, so its reset value is never used
      resume_pc_q    <= '0;
      target_valid_q <= 1'b0;
      target_pc_q    <= '0;
    end else begin
      resume_pc_q    <= resume_pc_d;
      target_valid_q <= target_valid_d;
      target_pc_q    <= target_pc_d;
      live_q      <= live_d;
      done_q      <= done_d;
      renamed_q   <= renamed_d;
      fflags_q    <= fflags_d;
      head_q      <= head_d;
      tail_q      <= tail_d;
      state_q     <= state_d;
      next_kind_q <= next_kind_d;
      // Idle cycles carry zeros, so no field read by the units is unknown
      complete_q  <= complete_d.valid ? complete_d : '0;
      flush_q     <= flush_d;

      // Free entries and empty, as the IDU sees them next cycle
      if (tail_d.wrap == head_d.wrap) begin
        free_q <= GCT_IDX_W'(GCT_DEPTH) - (tail_d.idx - head_d.idx);
      end else begin
        free_q <= head_d.idx - tail_d.idx;
      end
      empty_q <= (tail_d == head_d) && (state_d != HEAD_FLUSH);

      // Serializer state of the head group
      if (fxu_gct_sys_i.valid) begin
        sys_valid_q            <= 1'b1;
        sys_gct_q              <= fxu_gct_sys_i.gct;
        sys_op_q               <= fxu_gct_sys_i.op;
        sys_wrote_q            <= sys_write;
        sfence_info_q.has_addr <= !fxu_gct_sys_i.rs1_zero;
        sfence_info_q.has_asid <= !fxu_gct_sys_i.rs2_zero;
        sfence_info_q.vaddr    <= fxu_gct_sys_i.operand;
        sfence_info_q.asid     <= fxu_gct_sys_i.operand2[ASID_W-1:0];
        fence_done_q           <= 1'b0;
      end else if ((do_complete && head_sys) || flush_d.valid) begin
        sys_valid_q  <= 1'b0;
        fence_done_q <= 1'b0;
      end else if (fence_done_set) begin
        fence_done_q <= 1'b1;
      end

      sfence_q       <= sfence_info_q;
      sfence_q.valid <= sfence_start;
    end
  end

  // Only one serializer can be in flight, because the IDU dispatches nothing
  // behind it. Its CSR address is kept from dispatch, so the CSR read in EX
  // starts from a register rather than from the request.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sys_csr_q <= '0;
      sys_rs1_q <= '0;
      sys_rd_q  <= '0;
    end else begin
      for (int k = 0; k < SLOTS; k++) begin
        if (dispatch && idu_dispatch_i.uop[k].valid && idu_dispatch_i.uop[k].fu == FU_SYS) begin
          sys_csr_q <= idu_dispatch_i.uop[k].imm[11:0];
          sys_rs1_q <= idu_dispatch_i.uop[k].imm[16:12];
          sys_rd_q  <= idu_dispatch_i.uop[k].dst.idx;
        end
      end
    end
  end

  // Entry payload is not reset; live and done bits guard it
  always_ff @(posedge clk_i) begin
    if (dispatch) begin
      entry_q[tail_q.idx].length     <= idu_dispatch_i.length;
      entry_q[tail_q.idx].serial     <= idu_dispatch_i.serial;
      entry_q[tail_q.idx].has_branch <= idu_dispatch_i.br.valid;
      for (int k = 0; k < SLOTS; k++) begin
        entry_q[tail_q.idx].slot[k].first     <= idu_dispatch_i.uop[k].first;
        entry_q[tail_q.idx].slot[k].pc_offset <= idu_dispatch_i.uop[k].pc_offset;
        entry_q[tail_q.idx].slot[k].rvc       <= idu_dispatch_i.uop[k].rvc;
        entry_q[tail_q.idx].slot[k].dst_valid <= idu_dispatch_i.uop[k].dst_valid;
        entry_q[tail_q.idx].slot[k].dst       <= idu_dispatch_i.uop[k].dst;
        entry_q[tail_q.idx].slot[k].is_load   <= idu_dispatch_i.uop[k].fu == FU_LD;
        entry_q[tail_q.idx].slot[k].is_store  <= idu_dispatch_i.uop[k].fu == FU_STA;
      end
    end
    if (map_rename_i.valid) begin
      for (int k = 0; k < SLOTS; k++) begin
        entry_q[map_rename_i.gct.idx].slot[k].pdst <= map_rename_i.uop[k].pdst;
        if (map_rename_i.br.slot == SLOT_W'(k)) begin
          entry_q[map_rename_i.gct.idx].bq_id <= map_rename_i.uop[k].bq_id;
        end
      end
    end
  end

  // ==========================================================================
  // OUTPUTS
  // ==========================================================================
  assign gct_idu_free_o    = free_q;
  assign gct_idu_empty_o   = empty_q;
  assign gct_map_tail_o    = tail_q;
  assign gct_head_o        = head_q;
  assign gct_complete_o    = complete_q;
  assign gct_flush_o       = flush_q;
  assign gct_mmu_sfence_o  = sfence_q;
  assign gct_ifu_fence_i_o = (state_q == HEAD_FENCE_I);

endmodule

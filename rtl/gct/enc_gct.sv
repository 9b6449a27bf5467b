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
  // Its GVA is not read: a fetch fault has a guest address whenever V=1
  /* verilator lint_off UNUSEDSIGNAL */
  input  hyp_trap_t                         ifu_gct_fetch_htrap_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // BROADCASTS
  output complete_t                         gct_complete_o,
  output flush_t                            gct_flush_o,
  output csr_state_t                        gct_csr_o
);

  // ==========================================================================
  // DECLARATIONS
  // ==========================================================================
  // Table
  logic [GCT_DEPTH-1:0][SLOTS-1:0]  live_q;
  gct_tag_t                         head_q;
  gct_tag_t                         tail_q;
  logic [GCT_IDX_W-1:0]             free_q;
  logic                             empty_q;
  gct_entry_t                       head_entry;
  logic [SLOTS-1:0]                 head_live;
  logic [SLOTS-1:0]                 head_done;
  logic                             head_renamed;
  logic [4:0]                       head_fflags;

  // Oldest exception
  exc_record_t                      exc_q;
  exc_record_t                      sys_report;

  // Serializer in flight
  logic [11:0]                      sys_csr_q;
  logic                             sys_alias_q;   // supervisor address sent to a VS CSR
  logic [4:0]                       sys_rs1_q;     // register fields of a CSR access,
  logic [4:0]                       sys_rd_q;      // for the tval of an illegal one
  logic [2:0]                       sys_funct3;
  logic [31:0]                      sys_bits;      // instruction bits of an illegal one

  // Events
  finish_t [FINISH_BUSES-1:0]       finish;
  logic                             dispatch;
  logic                             redirect;
  logic                             do_complete;
  logic                             head_report;
  logic                             flush_next;
  logic                             refetch_next;
  logic                             trap;
  logic                             trap_irq;
  logic [4:0]                       trap_code;
  vaddr_t                           trap_epc;
  xlen_t                            trap_tval;
  hyp_trap_t                        trap_htrap;
  /* verilator lint_off UNUSEDSIGNAL */
  trap_target_e                     trap_target;   // read by the checker
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             mret;
  logic                             sret;
  logic                             sys_traps;

  // CSR file
  logic                             sys_write;
  logic                             sys_fence;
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

  // ==========================================================================
  // INPUT EVENTS
  // ==========================================================================
  assign finish = {fpu_gct_finish_i, lsu_gct_finish_i, fxu_gct_finish_i};

  // A flush in the same cycle has already emptied the table, so it wins
  assign redirect = fxu_redirect_i.valid & ~gct_flush_o.valid;

  // System op in EX that ends in a trap
  assign sys_traps = fxu_gct_sys_i.valid && in_flight(fxu_gct_sys_i.gct, head_q, tail_q)
                  && (gct_fxu_sys_o.illegal || fxu_gct_sys_i.op inside {SYS_ECALL, SYS_EBREAK});
  assign dispatch = idu_dispatch_i.valid & ~redirect & ~gct_flush_o.valid;

  // ==========================================================================
  // TABLE
  // ==========================================================================
  enc_gct_table u_table (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .dispatch_i       (dispatch),
    .dispatch_group_i (idu_dispatch_i),
    .rename_i         (map_rename_i),
    .finish_i         (finish),
    .sys_i            (fxu_gct_sys_i),
    .sys_traps_i      (sys_traps),
    .redirect_i       (redirect),
    .redirect_gct_i   (fxu_redirect_i.gct),
    .redirect_slot_i  (fxu_redirect_i.slot),
    .complete_i       (do_complete),
    .flush_i          (flush_next),
    .refetch_i        (refetch_next),
    .head_o           (head_q),
    .tail_o           (tail_q),
    .free_o           (free_q),
    .empty_o          (empty_q),
    .live_o           (live_q),
    .head_entry_o     (head_entry),
    .head_live_o      (head_live),
    .head_done_o      (head_done),
    .head_renamed_o   (head_renamed),
    .head_fflags_o    (head_fflags)
  );

  // ==========================================================================
  // HEAD CONTROL
  // ==========================================================================
  enc_gct_head u_head (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .head_i            (head_q),
    .tail_i            (tail_q),
    .head_entry_i      (head_entry),
    .head_live_i       (head_live),
    .head_done_i       (head_done),
    .head_renamed_i    (head_renamed),
    .head_fflags_i     (head_fflags),
    .head_pc_i         (fxu_gct_head_pc_i),
    .exc_i             (exc_q),
    .head_report_i     (head_report),
    .dispatch_i        (dispatch),
    .redirect_i        (redirect),
    .redirect_gct_i    (fxu_redirect_i.gct),
    .redirect_target_i (fxu_redirect_i.target),
    .fx_finish_i       (fxu_gct_finish_i),
    .sys_i             (fxu_gct_sys_i),
    .sys_write_i       (sys_write),
    .sys_fence_i       (sys_fence),
    .virt_i            (gct_csr_o.virt),
    .vmid_i            (gct_csr_o.hgatp_vmid),
    .fetch_htrap_i     (ifu_gct_fetch_htrap_i),
    .sq_empty_i        (lsu_gct_sq_empty_i),
    .side_effect_i     (lsu_gct_side_effect_i),
    .fence_i_done_i    (ifu_gct_fence_i_done_i),
    .sfence_done_i     (mmu_gct_sfence_done_i),
    .irq_valid_i       (irq_valid),
    .irq_code_i        (irq_code),
    .irq_wake_i        (irq_wake),
    .irq_pc_i          (irq_pc),
    .exc_pc_i          (exc_pc),
    .mepc_i            (mepc),
    .sepc_i            (sepc),
    .trap_o            (trap),
    .trap_irq_o        (trap_irq),
    .trap_code_o       (trap_code),
    .trap_epc_o        (trap_epc),
    .trap_tval_o       (trap_tval),
    .trap_htrap_o      (trap_htrap),
    .mret_o            (mret),
    .sret_o            (sret),
    .retire_count_o    (retire_count),
    .retire_fflags_o   (retire_fflags),
    .retire_fp_dirty_o (retire_fp_dirty),
    .head_complete_o   (do_complete),
    .flush_next_o      (flush_next),
    .refetch_o         (refetch_next),
    .complete_o        (gct_complete_o),
    .flush_o           (gct_flush_o),
    .sfence_o          (gct_mmu_sfence_o),
    .fence_i_o         (gct_ifu_fence_i_o)
  );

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

  // An illegal system op other than a CSR access carries a fixed encoding;
  // the fence encodings keep their register fields at zero, because the
  // decoder normally takes those ops first
  always_comb begin
    case (fxu_gct_sys_i.op)
      SYS_MRET:        sys_bits = 32'h3020_0073;
      SYS_SRET:        sys_bits = 32'h1020_0073;
      SYS_WFI:         sys_bits = 32'h1050_0073;
      SYS_SFENCE_VMA:  sys_bits = 32'h1200_0073;
      SYS_HFENCE_VVMA: sys_bits = 32'h2200_0073;
      SYS_HFENCE_GVMA: sys_bits = 32'h6200_0073;
      default:         sys_bits = {sys_csr_q, sys_rs1_q, sys_funct3, sys_rd_q, OPCODE_SYSTEM};
    endcase
  end

  always_comb begin
    sys_report       = '0;
    sys_report.valid = sys_traps;
    sys_report.gct   = fxu_gct_sys_i.gct;
    sys_report.slot  = fxu_gct_sys_i.slot;
    if (gct_fxu_sys_o.illegal) begin
      sys_report.cause = gct_fxu_sys_o.virt_instr ? EXC_VIRTUAL_INSTR : EXC_ILLEGAL;
      sys_report.tval  = XLEN'(sys_bits);
    end else if (fxu_gct_sys_i.op == SYS_ECALL) begin
      if (gct_csr_o.virt) begin
        sys_report.cause = (gct_csr_o.priv == PRIV_S) ? EXC_ECALL_VS : EXC_ECALL_U;
      end else begin
        sys_report.cause = exc_cause_e'(5'(EXC_ECALL_U) + 5'(gct_csr_o.priv));
      end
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
    .finish_i         (finish),
    .sys_report_i     (sys_report),
    .order_i          (lsu_gct_order_i),
    .dispatch_i       (dispatch),
    .dispatch_group_i (idu_dispatch_i),
    .redirect_i       (fxu_redirect_i),
    .flush_i          (flush_next),
    .complete_i       (do_complete),
    .exc_o            (exc_q),
    .head_report_o    (head_report)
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
    .csr_alias_i    (sys_alias_q),
    .sys_i          (fxu_gct_sys_i),
    .sys_o          (gct_fxu_sys_o),
    .sys_write_o    (sys_write),
    .gstage_fence_o (sys_fence),
    .mmu_csr_o      (gct_mmu_csr_o),
    .mmu_rdata_i    (mmu_gct_csr_rdata_i),
    .trap_i         (trap),
    .trap_irq_i     (trap_irq),
    .trap_code_i    (trap_code),
    .trap_epc_i     (trap_epc),
    .trap_tval_i    (trap_tval),
    .trap_htrap_i   (trap_htrap),
    .exc_code_i     (exc_q.cause),
    .trap_target_o  (trap_target),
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
  // SERIALIZER FIELDS
  // ==========================================================================
  // Only one serializer can be in flight, because the IDU dispatches nothing
  // behind it. Its CSR address is kept from dispatch, so the CSR read in EX
  // starts from a register rather than from the request. Whether a
  // supervisor address reaches a VS CSR is decided there too, because V
  // changes only at a flush.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sys_csr_q   <= '0;
      sys_alias_q <= 1'b0;
      sys_rs1_q   <= '0;
      sys_rd_q    <= '0;
    end else begin
      for (int k = 0; k < SLOTS; k++) begin
        if (dispatch && idu_dispatch_i.uop[k].valid && idu_dispatch_i.uop[k].fu == FU_SYS) begin
          sys_csr_q   <= idu_dispatch_i.uop[k].imm[11:0];
          sys_alias_q <= gct_csr_o.virt && (idu_dispatch_i.uop[k].imm[11:0] inside {
              CSR_SSTATUS, CSR_SIE, CSR_STVEC, CSR_SSCRATCH, CSR_SEPC, CSR_SCAUSE, CSR_STVAL,
              CSR_SIP, CSR_SATP});
          sys_rs1_q   <= idu_dispatch_i.uop[k].imm[16:12];
          sys_rd_q    <= idu_dispatch_i.uop[k].dst.idx;
        end
      end
    end
  end

  // ==========================================================================
  // OUTPUTS
  // ==========================================================================
  assign gct_idu_free_o  = free_q;
  assign gct_idu_empty_o = empty_q;
  assign gct_map_tail_o  = tail_q;
  assign gct_head_o      = head_q;

endmodule

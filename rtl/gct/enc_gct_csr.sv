// Machine, supervisor and hypervisor CSR file, counters, trap entry and return.
module enc_gct_csr
  import enc_pkg::*;
  import enc_gct_pkg::*;
(
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic [XLEN-1:0]     hart_id_i,
  input  logic [63:0]         time_i,
  input  logic                irq_m_ext_i,
  input  logic                irq_s_ext_i,
  input  logic                irq_m_timer_i,
  input  logic                irq_m_soft_i,
  input  logic                irq_s_timer_i,
  input  logic                irq_s_soft_i,
  input  bus_err_t            bus_err_i,

  // SYSTEM OP IN EX
  // The address comes from the dispatched op; the tag, slot, address and
  // second operand of the request are used by the completion table
  input  logic [11:0]         csr_addr_i,
  input  logic                csr_alias_i,    // in V=1, a supervisor address of a VS CSR
  /* verilator lint_off UNUSEDSIGNAL */
  input  sys_req_t            sys_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output sys_resp_t           sys_o,
  output logic                sys_write_o,
  output logic                gstage_fence_o,  // write turns vsatp or hgatp on or off
  output csr_bus_t            mmu_csr_o,
  input  xlen_t               mmu_rdata_i,

  // TRAP ENTRY
  input  logic                trap_i,
  input  logic                trap_irq_i,
  input  logic [4:0]          trap_code_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  vaddr_t              trap_epc_i,     // always even
  /* verilator lint_on UNUSEDSIGNAL */
  input  xlen_t               trap_tval_i,
  input  hyp_trap_t           trap_htrap_i,
  input  logic [4:0]          exc_code_i,     // cause of the recorded exception
  output trap_target_e        trap_target_o,
  output vaddr_t              exc_pc_o,
  output vaddr_t              irq_pc_o,

  // RETURN
  input  logic                mret_i,
  input  logic                sret_i,
  output vaddr_t              mepc_o,
  output vaddr_t              sepc_o,         // vsepc in V=1

  // COMPLETION
  input  logic [SLOT_W-1:0]   retire_count_i,
  input  logic [4:0]          fflags_i,
  input  logic                fp_dirty_i,

  // INTERRUPTS
  output logic                irq_valid_o,
  output logic [4:0]          irq_code_o,
  output logic                irq_wake_o,

  output csr_state_t          csr_o
);

  // ==========================================================================
  // FIELD MASKS
  // ==========================================================================
  localparam xlen_t MISA_VALUE = 64'h8000_0000_0014_11AD;  // RV64 IMAFDCHSU
  localparam xlen_t SSTATUS_MASK = 64'h8000_0003_000D_E762;
  localparam logic [23:0] MEDELEG_MASK = 24'hFC_B7FE;
  localparam int unsigned IRQ_W = IRQ_BUS_ERR + 1;
  localparam logic [11:0] SUP_IRQ_MASK = 12'h222;  // SSI, STI, SEI
  localparam logic [IRQ_W-1:0] MIE_MASK = 17'h1_1EEE;  // standard, VS, SGEI and the bus error
  localparam logic [IRQ_W-1:0] VS_IRQ_MASK = 17'h0_0444;  // VSSI, VSTI, VSEI
  localparam logic [IRQ_W-1:0] HIE_MASK = 17'h0_1444;  // VS and SGEI
  localparam logic [1:0] LEVEL_HS = 2'd2;

  // ==========================================================================
  // REGISTERS
  // ==========================================================================
  logic [23:0]           medeleg_q;
  logic [11:0]           mideleg_q;
  logic [IRQ_W-1:0]      irq_enable_q;   // mie
  xlen_t                 mtvec_q;
  xlen_t                 stvec_q;
  xlen_t                 mscratch_q;
  xlen_t                 sscratch_q;
  xlen_t                 mepc_q;
  xlen_t                 sepc_q;
  xlen_t                 mcause_q;
  xlen_t                 scause_q;
  xlen_t                 mtval_q;
  xlen_t                 stval_q;
  logic [3:0]            satp_mode_q;
  logic [ASID_W-1:0]     satp_asid_q;
  logic [SATP_PPN_W-1:0] satp_ppn_q;
  logic [2:0]            mcounteren_q;
  logic [2:0]            scounteren_q;
  logic                  scalar_q;

  // ==========================================================================
  // READ VIEWS
  // ==========================================================================
  xlen_t        mstatus;
  xlen_t        vsstatus;
  priv_e        priv;
  logic         virt;
  logic         sie;
  logic         mie;
  logic         vs_sie;
  logic [1:0]   mpp;
  logic         mpv;
  logic [1:0]   fs;
  logic [1:0]   vs_fs;
  logic         mprv;
  logic         sum;
  logic         mxr;
  logic         vs_sum;
  logic         vs_mxr;
  logic         tvm;
  logic         tw;
  logic         tsr;
  logic [4:0]   fflags;
  logic [2:0]   frm;
  logic [63:0]  mcycle;
  logic [63:0]  minstret;
  logic         inhibit_cycle;
  logic         inhibit_instret;
  bus_err_t     bus_err;       // mbuserr
  logic [11:0]  irq_pending;
  logic [11:0]  irq_written;
  logic [IRQ_W-1:0] mip;
  logic [IRQ_W-1:0] sup_delegated;
  xlen_t        rdata;
  xlen_t        rmw_data;
  logic         exists;
  logic         pmp_csr;
  logic         is_csr_op;
  logic         csr_write;
  logic         illegal;
  logic         virt_instr;
  xlen_t        wdata;
  logic         write;

  // Hypervisor CSRs
  xlen_t                 hcsr_rdata;
  logic                  hcsr_hit;
  logic [3:0]            hgatp_mode;
  logic [VMID_W-1:0]     hgatp_vmid;
  logic [SATP_PPN_W-1:0] hgatp_ppn;
  logic [3:0]            vsatp_mode;
  logic [ASID_W-1:0]     vsatp_asid;
  logic [SATP_PPN_W-1:0] vsatp_ppn;
  logic                  spv;
  logic                  spvp;
  logic                  hu;
  logic                  vtvm;
  logic                  vtw;
  logic                  vtsr;
  logic [2:0]            hcounteren;
  logic [IRQ_W-1:0]      hideleg;
  logic [23:0]           hedeleg;
  xlen_t                 vstvec;
  xlen_t                 vsepc;
  logic [63:0]           guest_time;

  // Access of the op in EX
  logic [11:0]  csr_addr;      // supervisor aliases sent to the VS CSRs in V=1
  logic         csr_alias;
  logic [1:0]   level;         // privilege level the hart holds, HS counted as 2
  logic         counter;
  logic [1:0]   counter_index;
  logic         counter_m_ok;
  logic         counter_h_ok;
  logic         counter_s_ok;
  logic         fp_off;

  assign sup_delegated = IRQ_W'(mideleg_q);

  // vsie and vsip show the VS bits delegated in hideleg at the supervisor
  // positions
  logic [IRQ_W-1:0] vs_enable_view;
  logic [IRQ_W-1:0] vs_pending_view;

  assign vs_enable_view  = (irq_enable_q & hideleg) >> 1;
  assign vs_pending_view = (mip & hideleg) >> 1;

  // ==========================================================================
  // ADDRESS
  // ==========================================================================
  // With V=1 the supervisor addresses reach the VS CSRs, which sit 0x100
  // above them. scounteren and senvcfg are not among them.
  assign csr_alias = csr_alias_i;
  assign csr_addr  = {csr_addr_i[11:10], csr_alias ? 2'b10 : csr_addr_i[9:8], csr_addr_i[7:0]};

  // ==========================================================================
  // READ
  // ==========================================================================
  assign pmp_csr = (csr_addr == CSR_PMPCFG0) || (csr_addr == CSR_PMPCFG2) ||
                   (csr_addr[11:4] == CSR_PMPADDR0[11:4]);

  always_comb begin
    rdata  = '0;
    exists = 1'b1;
    case (csr_addr)
      CSR_FFLAGS:        rdata = XLEN'(fflags);
      CSR_FRM:           rdata = XLEN'(frm);
      CSR_FCSR:          rdata = XLEN'({frm, fflags});
      CSR_CYCLE:         rdata = mcycle;
      CSR_TIME:          rdata = virt ? guest_time : time_i;
      CSR_INSTRET:       rdata = minstret;
      CSR_SSTATUS:       rdata = mstatus & SSTATUS_MASK;
      CSR_SIE:           rdata = XLEN'(irq_enable_q & sup_delegated);
      CSR_STVEC:         rdata = stvec_q;
      CSR_SCOUNTEREN:    rdata = XLEN'(scounteren_q);
      CSR_SENVCFG:       rdata = '0;
      CSR_SSCRATCH:      rdata = sscratch_q;
      CSR_SEPC:          rdata = sepc_q;
      CSR_SCAUSE:        rdata = scause_q;
      CSR_STVAL:         rdata = stval_q;
      CSR_SIP:           rdata = XLEN'(irq_pending & mideleg_q);
      CSR_SATP:          rdata = {satp_mode_q, satp_asid_q, satp_ppn_q};
      CSR_VSSTATUS:      rdata = vsstatus;
      CSR_VSIE:          rdata = XLEN'(vs_enable_view);
      CSR_VSIP:          rdata = XLEN'(vs_pending_view);
      CSR_HIE:           rdata = XLEN'(irq_enable_q & HIE_MASK);
      CSR_HIP:           rdata = XLEN'(mip & VS_IRQ_MASK);
      CSR_HVIP:          rdata = XLEN'(mip & VS_IRQ_MASK);
      CSR_MVENDORID:     rdata = '0;
      CSR_MARCHID:       rdata = '0;
      CSR_MIMPID:        rdata = '0;
      CSR_MHARTID:       rdata = hart_id_i;
      CSR_MCONFIGPTR:    rdata = '0;
      CSR_MSTATUS:       rdata = mstatus;
      CSR_MISA:          rdata = MISA_VALUE;
      CSR_MEDELEG:       rdata = XLEN'(medeleg_q);
      CSR_MIDELEG:       rdata = XLEN'(sup_delegated | HIE_MASK);
      CSR_MIE:           rdata = XLEN'(irq_enable_q);
      CSR_MTVEC:         rdata = mtvec_q;
      CSR_MCOUNTEREN:    rdata = XLEN'(mcounteren_q);
      CSR_MENVCFG:       rdata = '0;
      CSR_MCOUNTINHIBIT: rdata = XLEN'({inhibit_instret, 1'b0, inhibit_cycle});
      CSR_MSCRATCH:      rdata = mscratch_q;
      CSR_MEPC:          rdata = mepc_q;
      CSR_MCAUSE:        rdata = mcause_q;
      CSR_MTVAL:         rdata = mtval_q;
      CSR_MIP:           rdata = XLEN'(mip);
      CSR_MCYCLE:        rdata = mcycle;
      CSR_MINSTRET:      rdata = minstret;
      CSR_MDISPCTL:      rdata = XLEN'(scalar_q);
      CSR_MBUSERR:       rdata = {bus_err.valid, bus_err.writeback, 14'b0, bus_err.paddr};
      default: begin
        rdata  = hcsr_hit ? hcsr_rdata : mmu_rdata_i;
        exists = hcsr_hit || pmp_csr;
      end
    endcase
  end

  // ==========================================================================
  // ACCESS CHECK
  // ==========================================================================
  // The checks follow the reference simulator's order, because an access
  // can fail more than one of them: a missing CSR or a write of a read-only
  // one first, then the privilege level, then the counter enables, then the
  // rules of single CSRs. Only the privilege level and the counter enables
  // of the hypervisor and VS give a virtual-instruction exception.
  assign is_csr_op = sys_i.op inside {SYS_CSRRW, SYS_CSRRS, SYS_CSRRC,
                                      SYS_CSRRWI, SYS_CSRRSI, SYS_CSRRCI};
  assign csr_write = (sys_i.op inside {SYS_CSRRW, SYS_CSRRWI}) || !sys_i.rs1_zero;

  always_comb begin
    case (priv)
      PRIV_M:  level = 2'd3;
      PRIV_S:  level = virt ? 2'd1 : LEVEL_HS;
      default: level = 2'd0;
    endcase
  end

  // Enable bit of cycle, time or instret; index 3 is never a counter here
  function automatic logic counter_enable(logic [2:0] enables, logic [1:0] index);
    logic [3:0] bits;
    bits = {1'b0, enables};
    return bits[index];
  endfunction

  assign counter       = csr_addr_i inside {CSR_CYCLE, CSR_TIME, CSR_INSTRET};
  assign counter_index = csr_addr_i[1:0];
  assign counter_m_ok  = (priv == PRIV_M) || counter_enable(mcounteren_q, counter_index);
  assign counter_h_ok  = !virt || counter_enable(hcounteren, counter_index);
  assign counter_s_ok  = (priv != PRIV_U) || counter_enable(scounteren_q, counter_index);
  assign fp_off        = (fs == 2'b00) || (virt && vs_fs == 2'b00);

  always_comb begin
    illegal    = 1'b0;
    virt_instr = 1'b0;
    if (is_csr_op) begin
      if (!exists || (csr_write && csr_addr_i[11:10] == 2'b11)) begin
        illegal = 1'b1;
      end else if (level < csr_addr_i[9:8]) begin
        illegal    = 1'b1;
        virt_instr = virt && (csr_addr_i[9:8] <= LEVEL_HS);
      end else if (counter && !counter_m_ok) begin
        illegal = 1'b1;
      end else if (counter && (!counter_h_ok || !counter_s_ok)) begin
        illegal    = 1'b1;
        virt_instr = virt;
      end else if (csr_addr_i == CSR_SATP) begin
        illegal    = virt ? vtvm : (priv == PRIV_S && tvm);
        virt_instr = virt && vtvm;
      end else if (csr_addr_i == CSR_HGATP) begin
        illegal = (priv == PRIV_S) && tvm;
      end else if (csr_addr_i inside {CSR_FFLAGS, CSR_FRM, CSR_FCSR}) begin
        illegal = fp_off;
      end
    end else begin
      // The decoder finds these from the mode as well; the check here is kept
      // so a system op never runs in a mode that forbids it
      case (sys_i.op)
        SYS_MRET: illegal = (priv != PRIV_M);
        SYS_SRET: begin
          illegal    = virt ? (priv == PRIV_U || vtsr) : (priv == PRIV_U || (priv == PRIV_S && tsr));
          virt_instr = virt && (priv == PRIV_U || vtsr);
        end
        SYS_WFI: begin
          illegal    = (priv != PRIV_M) && (tw || priv == PRIV_U || (virt && vtw));
          virt_instr = !tw && virt && (priv == PRIV_U || vtw);
        end
        SYS_SFENCE_VMA: begin
          illegal    = virt ? (priv == PRIV_U || vtvm) : (priv == PRIV_U || (priv == PRIV_S && tvm));
          virt_instr = virt && (priv == PRIV_U || vtvm);
        end
        SYS_HFENCE_VVMA: begin
          illegal    = virt || (priv == PRIV_U);
          virt_instr = virt;
        end
        SYS_HFENCE_GVMA: begin
          illegal    = virt || (priv == PRIV_U) || (priv == PRIV_S && tvm);
          virt_instr = virt;
        end
        default: illegal = 1'b0;
      endcase
    end
  end

  // A set or clear of mip or sip starts from the written S-level bits, so
  // an interrupt input high at the time is not latched into them
  always_comb begin
    case (csr_addr)
      CSR_MIP: rmw_data = XLEN'(irq_written);
      CSR_SIP: rmw_data = XLEN'(irq_written & mideleg_q);
      default: rmw_data = rdata;
    endcase
  end

  always_comb begin
    case (sys_i.op)
      SYS_CSRRS, SYS_CSRRSI: wdata = rmw_data | sys_i.operand;
      SYS_CSRRC, SYS_CSRRCI: wdata = rmw_data & ~sys_i.operand;
      default:               wdata = sys_i.operand;
    endcase
  end

  assign write            = sys_i.valid && is_csr_op && csr_write && !illegal;
  assign sys_write_o      = write;
  assign sys_o.rdata      = rdata;
  assign sys_o.illegal    = illegal;
  assign sys_o.virt_instr = virt_instr;

  // A write that takes vsatp or hgatp to or from Bare must clear every guest
  // translation, because such a change takes effect without a fence. A mode
  // the write would not take counts as no change.
  always_comb begin
    gstage_fence_o = 1'b0;
    if (write && csr_addr == CSR_VSATP
        && wdata[63:60] inside {SATP_MODE_BARE, SATP_MODE_SV39, SATP_MODE_SV48}) begin
      gstage_fence_o = (wdata[63:60] == SATP_MODE_BARE) != (vsatp_mode == SATP_MODE_BARE);
    end
    if (write && csr_addr == CSR_HGATP
        && wdata[63:60] inside {SATP_MODE_BARE, HGATP_MODE_SV39X4, HGATP_MODE_SV48X4}) begin
      gstage_fence_o = (wdata[63:60] == SATP_MODE_BARE) != (hgatp_mode == SATP_MODE_BARE);
    end
  end

  // ==========================================================================
  // CSR WRITE
  // ==========================================================================
  // A write is applied from a register in the cycle after the op's EX, to
  // keep the read and the operand off the paths into the CSRs. Nothing
  // younger is in flight, and the op completes no earlier than that cycle.
  logic         write_q;
  logic [11:0]  write_addr_q;
  logic         write_alias_q;
  xlen_t        write_data_q;
  logic         write_pmp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write) begin
      write_addr_q  <= csr_addr;
      write_alias_q <= csr_alias;
      write_data_q  <= wdata;
    end
  end

  // PMP registers live in the MMU, read in EX and written a cycle later
  assign write_pmp       = write_q && ((write_addr_q == CSR_PMPCFG0)
                                       || (write_addr_q == CSR_PMPCFG2)
                                       || (write_addr_q[11:4] == CSR_PMPADDR0[11:4]));
  assign mmu_csr_o.we    = write_pmp;
  assign mmu_csr_o.addr  = write_pmp ? write_addr_q : csr_addr_i;
  assign mmu_csr_o.wdata = write_data_q;

  // ==========================================================================
  // STATUS AND FP CSRS
  // ==========================================================================
  enc_gct_csr_status u_status (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .write_valid_i (write_q),
    .write_addr_i  (write_addr_q),
    .write_data_i  (write_data_q),
    .trap_i        (trap_i),
    .trap_target_i (trap_target_o),
    .trap_gva_i    (trap_htrap_i.gva),
    .mret_i        (mret_i),
    .sret_i        (sret_i),
    .spv_i         (spv),
    .fflags_i      (fflags_i),
    .fp_dirty_i    (fp_dirty_i),
    .mstatus_o     (mstatus),
    .vsstatus_o    (vsstatus),
    .priv_o        (priv),
    .virt_o        (virt),
    .sie_o         (sie),
    .mie_o         (mie),
    .vs_sie_o      (vs_sie),
    .mpp_o         (mpp),
    .mpv_o         (mpv),
    .fs_o          (fs),
    .vs_fs_o       (vs_fs),
    .mprv_o        (mprv),
    .sum_o         (sum),
    .mxr_o         (mxr),
    .vs_sum_o      (vs_sum),
    .vs_mxr_o      (vs_mxr),
    .tvm_o         (tvm),
    .tw_o          (tw),
    .tsr_o         (tsr),
    .fflags_o      (fflags),
    .frm_o         (frm)
  );

  // ==========================================================================
  // HYPERVISOR AND VS CSRS
  // ==========================================================================
  enc_gct_hcsr u_hcsr (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .time_i        (time_i),
    .read_addr_i   (csr_addr),
    .read_data_o   (hcsr_rdata),
    .read_hit_o    (hcsr_hit),
    .write_valid_i (write_q),
    .write_addr_i  (write_addr_q),
    .write_alias_i (write_alias_q),
    .write_data_i  (write_data_q),
    .priv_i        (priv),
    .virt_i        (virt),
    .trap_i        (trap_i),
    .trap_target_i (trap_target_o),
    .trap_irq_i    (trap_irq_i),
    .trap_code_i   (trap_code_i),
    .trap_epc_i    (trap_epc_i),
    .trap_tval_i   (trap_tval_i),
    .trap_htrap_i  (trap_htrap_i),
    .sret_i        (sret_i),
    .hgatp_ppn_o   (hgatp_ppn),
    .hgatp_vmid_o  (hgatp_vmid),
    .hgatp_mode_o  (hgatp_mode),
    .vsatp_mode_o  (vsatp_mode),
    .vsatp_asid_o  (vsatp_asid),
    .vsatp_ppn_o   (vsatp_ppn),
    .spv_o         (spv),
    .spvp_o        (spvp),
    .hu_o          (hu),
    .vtvm_o        (vtvm),
    .vtw_o         (vtw),
    .vtsr_o        (vtsr),
    .hcounteren_o  (hcounteren),
    .hideleg_o     (hideleg),
    .hedeleg_o     (hedeleg),
    .vstvec_o      (vstvec),
    .vsepc_o       (vsepc),
    .guest_time_o  (guest_time)
  );

  // ==========================================================================
  // INTERRUPTS AND TRAP TARGETS
  // ==========================================================================
  enc_gct_csr_irq u_irq (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .irq_m_ext_i   (irq_m_ext_i),
    .irq_s_ext_i   (irq_s_ext_i),
    .irq_m_timer_i (irq_m_timer_i),
    .irq_m_soft_i  (irq_m_soft_i),
    .irq_s_timer_i (irq_s_timer_i),
    .irq_s_soft_i  (irq_s_soft_i),
    .bus_err_i     (bus_err_i),
    .priv_i        (priv),
    .virt_i        (virt),
    .mie_i         (mie),
    .sie_i         (sie),
    .vs_sie_i      (vs_sie),
    .irq_enable_i  (irq_enable_q),
    .mideleg_i     (mideleg_q),
    .hideleg_i     (hideleg),
    .medeleg_i     (medeleg_q),
    .hedeleg_i     (hedeleg),
    .mtvec_i       (mtvec_q),
    .stvec_i       (stvec_q),
    .vstvec_i      (vstvec),
    .csr_write_i   (write),
    .write_valid_i (write_q),
    .write_addr_i  (write_addr_q),
    .write_data_i  (write_data_q),
    .trap_irq_i    (trap_irq_i),
    .exc_code_i    (exc_code_i),
    .target_o      (trap_target_o),
    .exc_pc_o      (exc_pc_o),
    .irq_pc_o      (irq_pc_o),
    .irq_pending_o (irq_pending),
    .irq_written_o (irq_written),
    .mip_o         (mip),
    .bus_err_o     (bus_err),
    .irq_valid_o   (irq_valid_o),
    .irq_code_o    (irq_code_o),
    .irq_wake_o    (irq_wake_o)
  );

  assign mepc_o = mepc_q;
  assign sepc_o = virt ? vsepc : sepc_q;

  // ==========================================================================
  // COUNTERS
  // ==========================================================================
  enc_gct_csr_counter u_counter (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .retire_count_i    (retire_count_i),
    .write_valid_i     (write_q),
    .write_addr_i      (write_addr_q),
    .write_data_i      (write_data_q),
    .mcycle_o          (mcycle),
    .minstret_o        (minstret),
    .inhibit_cycle_o   (inhibit_cycle),
    .inhibit_instret_o (inhibit_instret)
  );

  // ==========================================================================
  // STATE UPDATE
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      medeleg_q         <= '0;
      mideleg_q         <= '0;
      irq_enable_q      <= '0;
      mtvec_q           <= '0;
      stvec_q           <= '0;
      mscratch_q        <= '0;
      sscratch_q        <= '0;
      mepc_q            <= '0;
      sepc_q            <= '0;
      mcause_q          <= '0;
      scause_q          <= '0;
      mtval_q           <= '0;
      stval_q           <= '0;
      satp_mode_q       <= SATP_MODE_BARE;
      satp_asid_q       <= '0;
      satp_ppn_q        <= '0;
      mcounteren_q      <= '0;
      scounteren_q      <= '0;
      scalar_q          <= 1'b0;
    end else begin
      // CSR write, one cycle after the op's EX
      if (write_q) begin
        case (write_addr_q)
          CSR_SIE: begin
            irq_enable_q <= (irq_enable_q & ~sup_delegated) | (write_data_q[IRQ_W-1:0] & sup_delegated);
          end
          CSR_VSIE: begin
            irq_enable_q <= (irq_enable_q & ~hideleg) | ({write_data_q[IRQ_W-2:0], 1'b0} & hideleg);
          end
          CSR_HIE: begin
            irq_enable_q <= (irq_enable_q & ~HIE_MASK) | (write_data_q[IRQ_W-1:0] & HIE_MASK);
          end
          CSR_STVEC:      stvec_q <= {write_data_q[63:2], 1'b0, write_data_q[0]};
          CSR_SCOUNTEREN: scounteren_q <= write_data_q[2:0];
          CSR_SSCRATCH:   sscratch_q <= write_data_q;
          CSR_SEPC:       sepc_q <= {write_data_q[63:1], 1'b0};
          CSR_SCAUSE:     scause_q <= write_data_q;
          CSR_STVAL:      stval_q <= write_data_q;
          CSR_SATP: begin
            // Any other mode leaves the whole register unchanged
            if (write_data_q[63:60] inside {SATP_MODE_BARE, SATP_MODE_SV39, SATP_MODE_SV48}) begin
              satp_mode_q <= write_data_q[63:60];
              satp_asid_q <= write_data_q[59:44];
              satp_ppn_q  <= write_data_q[43:0];
            end
          end
          CSR_MEDELEG:       medeleg_q <= write_data_q[23:0] & MEDELEG_MASK;
          CSR_MIDELEG:       mideleg_q <= write_data_q[11:0] & SUP_IRQ_MASK;
          CSR_MIE:           irq_enable_q <= write_data_q[IRQ_W-1:0] & MIE_MASK;
          CSR_MTVEC:         mtvec_q <= {write_data_q[63:2], 1'b0, write_data_q[0]};
          CSR_MCOUNTEREN:    mcounteren_q <= write_data_q[2:0];
          CSR_MSCRATCH:      mscratch_q <= write_data_q;
          CSR_MEPC:          mepc_q <= {write_data_q[63:1], 1'b0};
          CSR_MCAUSE:        mcause_q <= write_data_q;
          CSR_MTVAL:         mtval_q <= write_data_q;
          CSR_MDISPCTL:      scalar_q <= write_data_q[MDISPCTL_SCALAR_BIT];
          default: ;
        endcase
      end

      // Trap entry; the VS CSRs are written in the hypervisor module
      if (trap_i && trap_target_o == TRAP_HS) begin
        sepc_q   <= {trap_epc_i[63:1], 1'b0};
        scause_q <= {trap_irq_i, 58'b0, trap_code_i};
        stval_q  <= trap_tval_i;
      end else if (trap_i && trap_target_o == TRAP_M) begin
        mepc_q   <= {trap_epc_i[63:1], 1'b0};
        mcause_q <= {trap_irq_i, 58'b0, trap_code_i};
        mtval_q  <= trap_tval_i;
      end
    end
  end

  // ==========================================================================
  // STATE TO OTHER UNITS
  // ==========================================================================
  // MPRV takes MPV only when MPP is not M
  always_comb begin
    csr_o             = '0;
    csr_o.priv        = priv;
    csr_o.virt        = virt;
    csr_o.ls_priv     = mprv ? priv_e'(mpp) : priv;
    csr_o.ls_virt     = (mprv && mpp != 2'(PRIV_M)) ? mpv : virt;
    csr_o.satp_mode   = satp_mode_q;
    csr_o.satp_asid   = satp_asid_q;
    csr_o.satp_ppn    = satp_ppn_q;
    csr_o.sum         = sum;
    csr_o.mxr         = mxr;
    csr_o.fs          = fs;
    csr_o.tvm         = tvm;
    csr_o.tw          = tw;
    csr_o.tsr         = tsr;
    csr_o.frm         = frm;
    csr_o.scalar_mode = scalar_q;
    csr_o.vsatp_mode  = vsatp_mode;
    csr_o.vsatp_asid  = vsatp_asid;
    csr_o.vsatp_ppn   = vsatp_ppn;
    csr_o.vs_sum      = vs_sum;
    csr_o.vs_mxr      = vs_mxr;
    csr_o.vs_fs       = vs_fs;
    csr_o.hgatp_mode  = hgatp_mode;
    csr_o.hgatp_vmid  = hgatp_vmid;
    csr_o.hgatp_ppn   = hgatp_ppn;
    csr_o.spvp        = spvp;
    csr_o.hu          = hu;
    csr_o.vtvm        = vtvm;
    csr_o.vtw         = vtw;
    csr_o.vtsr        = vtsr;
  end

endmodule

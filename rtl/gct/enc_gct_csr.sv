// Machine and supervisor CSR file, counters, trap entry and return.
module enc_gct_csr
  import enc_pkg::*;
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
  /* verilator lint_off UNUSEDSIGNAL */
  input  sys_req_t            sys_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output sys_resp_t           sys_o,
  output logic                sys_write_o,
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
  input  logic [3:0]          exc_code_i,     // cause of the recorded exception
  output vaddr_t              exc_pc_o,
  output vaddr_t              irq_pc_o,

  // RETURN
  input  logic                mret_i,
  input  logic                sret_i,
  output vaddr_t              mepc_o,
  output vaddr_t              sepc_o,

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
  localparam xlen_t MISA_VALUE = 64'h8000_0000_0014_112D;  // RV64 IMAFDCSU
  localparam xlen_t SSTATUS_MASK = 64'h8000_0003_000D_E762;
  localparam logic [15:0] MEDELEG_MASK = 16'hB3FF;
  localparam int unsigned IRQ_W = IRQ_BUS_ERR + 1;
  localparam logic [11:0] SUP_IRQ_MASK = 12'h222;  // SSI, STI, SEI
  localparam logic [IRQ_W-1:0] MIE_MASK = 17'h1_0AAA;  // standard six and the bus error

  // ==========================================================================
  // REGISTERS
  // ==========================================================================
  logic [15:0]           medeleg_q;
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
  logic                  menvcfg_fiom_q;
  logic                  senvcfg_fiom_q;
  logic                  scalar_q;

  // ==========================================================================
  // READ VIEWS
  // ==========================================================================
  xlen_t        mstatus;
  priv_e        priv;
  logic         sie;
  logic         mie;
  logic [1:0]   mpp;
  logic [1:0]   fs;
  logic         mprv;
  logic         sum;
  logic         mxr;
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
  logic         delegate;
  logic [11:0]  irq_pending;
  logic [IRQ_W-1:0] mip;
  logic [IRQ_W-1:0] sup_delegated;
  xlen_t        rdata;
  logic         exists;
  logic         pmp_csr;
  logic         counter_ok;
  logic         is_csr_op;
  logic         csr_write;
  logic         illegal;
  xlen_t        wdata;
  logic         write;

  assign sup_delegated = IRQ_W'(mideleg_q);

  // ==========================================================================
  // READ AND CHECK
  // ==========================================================================
  assign pmp_csr = (csr_addr_i == CSR_PMPCFG0) || (csr_addr_i == CSR_PMPCFG2) ||
                   (csr_addr_i[11:4] == CSR_PMPADDR0[11:4]);

  always_comb begin
    rdata      = '0;
    exists     = 1'b1;
    counter_ok = 1'b1;
    case (csr_addr_i)
      CSR_FFLAGS:        rdata = XLEN'(fflags);
      CSR_FRM:           rdata = XLEN'(frm);
      CSR_FCSR:          rdata = XLEN'({frm, fflags});
      CSR_CYCLE:         begin
        rdata      = mcycle;
        counter_ok = (priv == PRIV_M)
                  || (mcounteren_q[0] && (priv == PRIV_S || scounteren_q[0]));
      end
      CSR_TIME:          begin
        rdata      = time_i;
        counter_ok = (priv == PRIV_M)
                  || (mcounteren_q[1] && (priv == PRIV_S || scounteren_q[1]));
      end
      CSR_INSTRET:       begin
        rdata      = minstret;
        counter_ok = (priv == PRIV_M)
                  || (mcounteren_q[2] && (priv == PRIV_S || scounteren_q[2]));
      end
      CSR_SSTATUS:       rdata = mstatus & SSTATUS_MASK;
      CSR_SIE:           rdata = XLEN'(irq_enable_q & sup_delegated);
      CSR_STVEC:         rdata = stvec_q;
      CSR_SCOUNTEREN:    rdata = XLEN'(scounteren_q);
      CSR_SENVCFG:       rdata = XLEN'(senvcfg_fiom_q);
      CSR_SSCRATCH:      rdata = sscratch_q;
      CSR_SEPC:          rdata = sepc_q;
      CSR_SCAUSE:        rdata = scause_q;
      CSR_STVAL:         rdata = stval_q;
      CSR_SIP:           rdata = XLEN'(irq_pending & mideleg_q);
      CSR_SATP:          rdata = {satp_mode_q, satp_asid_q, satp_ppn_q};
      CSR_MVENDORID:     rdata = '0;
      CSR_MARCHID:       rdata = '0;
      CSR_MIMPID:        rdata = '0;
      CSR_MHARTID:       rdata = hart_id_i;
      CSR_MCONFIGPTR:    rdata = '0;
      CSR_MSTATUS:       rdata = mstatus;
      CSR_MISA:          rdata = MISA_VALUE;
      CSR_MEDELEG:       rdata = XLEN'(medeleg_q);
      CSR_MIDELEG:       rdata = XLEN'(mideleg_q);
      CSR_MIE:           rdata = XLEN'(irq_enable_q);
      CSR_MTVEC:         rdata = mtvec_q;
      CSR_MCOUNTEREN:    rdata = XLEN'(mcounteren_q);
      CSR_MENVCFG:       rdata = XLEN'(menvcfg_fiom_q);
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
        rdata  = mmu_rdata_i;
        exists = pmp_csr;
      end
    endcase
  end

  assign is_csr_op = sys_i.op inside {SYS_CSRRW, SYS_CSRRS, SYS_CSRRC,
                                      SYS_CSRRWI, SYS_CSRRSI, SYS_CSRRCI};
  assign csr_write = (sys_i.op inside {SYS_CSRRW, SYS_CSRRWI}) || !sys_i.rs1_zero;

  always_comb begin
    illegal = 1'b0;
    if (is_csr_op) begin
      illegal = !exists || !counter_ok
             || (2'(priv) < csr_addr_i[9:8])
             || (csr_write && csr_addr_i[11:10] == 2'b11)
             || (csr_addr_i inside {CSR_FFLAGS, CSR_FRM, CSR_FCSR} && fs == 2'b00)
             || (csr_addr_i == CSR_SATP && priv == PRIV_S && tvm);
    end else begin
      case (sys_i.op)
        SYS_MRET:       illegal = (priv != PRIV_M);
        SYS_SRET:       illegal = (priv == PRIV_U) || (priv == PRIV_S && tsr);
        SYS_WFI:        illegal = (priv != PRIV_M && tw) || (priv == PRIV_U);
        SYS_SFENCE_VMA: illegal = (priv == PRIV_U) || (priv == PRIV_S && tvm);
        default:        illegal = 1'b0;
      endcase
    end
  end

  always_comb begin
    case (sys_i.op)
      SYS_CSRRS, SYS_CSRRSI: wdata = rdata | sys_i.operand;
      SYS_CSRRC, SYS_CSRRCI: wdata = rdata & ~sys_i.operand;
      default:               wdata = sys_i.operand;
    endcase
  end

  assign write        = sys_i.valid && is_csr_op && csr_write && !illegal;
  assign sys_write_o  = write;
  assign sys_o.rdata  = rdata;
  assign sys_o.illegal = illegal;
  assign sys_o.virt_instr = 1'b0;

  // ==========================================================================
  // CSR WRITE
  // ==========================================================================
  // A write is applied from a register in the cycle after the op's EX, to
  // keep the read and the operand off the paths into the CSRs. Nothing
  // younger is in flight, and the op completes no earlier than that cycle.
  logic         write_q;
  logic [11:0]  write_addr_q;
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
      write_addr_q <= csr_addr_i;
      write_data_q <= wdata;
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
    .delegate_i    (delegate),
    .mret_i        (mret_i),
    .sret_i        (sret_i),
    .fflags_i      (fflags_i),
    .fp_dirty_i    (fp_dirty_i),
    .mstatus_o     (mstatus),
    .priv_o        (priv),
    .sie_o         (sie),
    .mie_o         (mie),
    .mpp_o         (mpp),
    .fs_o          (fs),
    .mprv_o        (mprv),
    .sum_o         (sum),
    .mxr_o         (mxr),
    .tvm_o         (tvm),
    .tw_o          (tw),
    .tsr_o         (tsr),
    .fflags_o      (fflags),
    .frm_o         (frm)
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
    .mie_i         (mie),
    .sie_i         (sie),
    .irq_enable_i  (irq_enable_q),
    .mideleg_i     (mideleg_q),
    .medeleg_i     (medeleg_q),
    .mtvec_i       (mtvec_q),
    .stvec_i       (stvec_q),
    .csr_write_i   (write),
    .write_valid_i (write_q),
    .write_addr_i  (write_addr_q),
    .write_data_i  (write_data_q),
    .trap_irq_i    (trap_irq_i),
    .exc_code_i    (exc_code_i),
    .delegate_o    (delegate),
    .exc_pc_o      (exc_pc_o),
    .irq_pc_o      (irq_pc_o),
    .irq_pending_o (irq_pending),
    .mip_o         (mip),
    .bus_err_o     (bus_err),
    .irq_valid_o   (irq_valid_o),
    .irq_code_o    (irq_code_o),
    .irq_wake_o    (irq_wake_o)
  );

  assign mepc_o = mepc_q;
  assign sepc_o = sepc_q;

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
      menvcfg_fiom_q    <= 1'b0;
      senvcfg_fiom_q    <= 1'b0;
      scalar_q          <= 1'b0;
    end else begin
      // CSR write, one cycle after the op's EX
      if (write_q) begin
        case (write_addr_q)
          CSR_SIE: begin
            irq_enable_q <= (irq_enable_q & ~sup_delegated) | (write_data_q[IRQ_W-1:0] & sup_delegated);
          end
          CSR_STVEC:      stvec_q <= {write_data_q[63:2], 1'b0, write_data_q[0]};
          CSR_SCOUNTEREN: scounteren_q <= write_data_q[2:0];
          CSR_SENVCFG:    senvcfg_fiom_q <= write_data_q[0];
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
          CSR_MEDELEG:       medeleg_q <= write_data_q[15:0] & MEDELEG_MASK;
          CSR_MIDELEG:       mideleg_q <= write_data_q[11:0] & SUP_IRQ_MASK;
          CSR_MIE:           irq_enable_q <= write_data_q[IRQ_W-1:0] & MIE_MASK;
          CSR_MTVEC:         mtvec_q <= {write_data_q[63:2], 1'b0, write_data_q[0]};
          CSR_MCOUNTEREN:    mcounteren_q <= write_data_q[2:0];
          CSR_MENVCFG:       menvcfg_fiom_q <= write_data_q[0];
          CSR_MSCRATCH:      mscratch_q <= write_data_q;
          CSR_MEPC:          mepc_q <= {write_data_q[63:1], 1'b0};
          CSR_MCAUSE:        mcause_q <= write_data_q;
          CSR_MTVAL:         mtval_q <= write_data_q;
          CSR_MDISPCTL:      scalar_q <= write_data_q[MDISPCTL_SCALAR_BIT];
          default: ;
        endcase
      end

      // Trap entry
      if (trap_i) begin
        if (delegate) begin
          sepc_q   <= {trap_epc_i[63:1], 1'b0};
          scause_q <= {trap_irq_i, 58'b0, trap_code_i};
          stval_q  <= trap_tval_i;
        end else begin
          mepc_q   <= {trap_epc_i[63:1], 1'b0};
          mcause_q <= {trap_irq_i, 58'b0, trap_code_i};
          mtval_q  <= trap_tval_i;
        end
      end
    end
  end

  // ==========================================================================
  // STATE TO OTHER UNITS
  // ==========================================================================
  always_comb begin
    csr_o             = '0;
    csr_o.priv        = priv;
    csr_o.ls_priv     = mprv ? priv_e'(mpp) : priv;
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
  end

endmodule

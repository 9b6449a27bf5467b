// Reference model of the hypervisor's traps, returns, interrupts and CSR access checks.
package enc_gct_hyp_model_pkg;

  import enc_pkg::*;

  typedef enum int {
    LEVEL_M,
    LEVEL_HS,
    LEVEL_VS
  } level_e;

  typedef enum int {
    ACCESS_OK,
    ACCESS_ILLEGAL,
    ACCESS_VIRTUAL
  } access_e;

  // ==========================================================================
  // FIELDS
  // ==========================================================================
  localparam int unsigned ST_SIE = 1;
  localparam int unsigned ST_MIE = 3;
  localparam int unsigned ST_SPIE = 5;
  localparam int unsigned ST_MPIE = 7;
  localparam int unsigned ST_SPP = 8;
  localparam int unsigned ST_MPP = 11;
  localparam int unsigned ST_FS = 13;
  localparam int unsigned ST_MPRV = 17;
  localparam int unsigned ST_SUM = 18;
  localparam int unsigned ST_MXR = 19;
  localparam int unsigned ST_TVM = 20;
  localparam int unsigned ST_TW = 21;
  localparam int unsigned ST_TSR = 22;
  localparam int unsigned ST_GVA = 38;
  localparam int unsigned ST_MPV = 39;

  localparam int unsigned HST_GVA = 6;
  localparam int unsigned HST_SPV = 7;
  localparam int unsigned HST_SPVP = 8;
  localparam int unsigned HST_HU = 9;
  localparam int unsigned HST_VTVM = 20;
  localparam int unsigned HST_VTW = 21;
  localparam int unsigned HST_VTSR = 22;

  localparam xlen_t XL64 = 64'h2;  // UXL, SXL and VSXL value
  localparam xlen_t FS_FIELD = 64'h6000;

  localparam xlen_t MSTATUS_WRITE = 64'h0000_00C0_007E_19AA | FS_FIELD;
  localparam xlen_t SSTATUS_WRITE = 64'h0000_0000_000C_0122 | FS_FIELD;
  localparam xlen_t HSTATUS_WRITE = 64'h0000_0000_0070_03C0;

  // FS and SD follow the FP ops of the unit, so the testbench leaves them out
  localparam xlen_t MSTATUS_CHECK = 64'h0000_00CF_007E_19AA;
  localparam xlen_t SSTATUS_CHECK = 64'h0000_0003_000C_0122;

  // Exceptions each register can delegate, as in the reference simulator
  localparam xlen_t MEDELEG_WRITE = 64'h00FC_B7FE;
  localparam xlen_t HEDELEG_WRITE = 64'h000C_B1FF;

  // Interrupt bits
  localparam xlen_t IRQ_S_BITS = 64'h222;
  localparam xlen_t IRQ_VS_BITS = 64'h444;
  localparam xlen_t IRQ_M_BITS = 64'h888;

  // SGEI is never pending with GEILEN 0, but its enable is writable and
  // mideleg reads it one, as in the reference simulator
  localparam xlen_t IRQ_H_BITS = IRQ_VS_BITS | 64'h1000;
  localparam xlen_t MIE_WRITE = 64'h1_0000 | IRQ_M_BITS | IRQ_S_BITS | IRQ_H_BITS;

  localparam xlen_t HGATP_MODE = 64'hF000_0000_0000_0000;
  localparam xlen_t HGATP_VMID = 64'h03FF_F000_0000_0000;
  localparam xlen_t HGATP_PPN = 64'h0000_0FFF_FFFF_FFFC;

  localparam xlen_t CAUSE_IRQ = 64'h8000_0000_0000_0000;
  localparam xlen_t TVEC_BASE = ~64'h3;

  // Interrupt order inside one level: MEI, MSI, MTI, bus error, SEI, SSI,
  // STI, VSEI, VSSI, VSTI
  localparam int unsigned IRQ_ORDER[10] = '{
    IRQ_MEI, IRQ_MSI, IRQ_MTI, IRQ_BUS_ERR, IRQ_SEI, IRQ_SSI, IRQ_STI, IRQ_VSEI, IRQ_VSSI, IRQ_VSTI
  };

  function automatic bit guest_page_fault(int unsigned cause);
    return cause inside {EXC_INSTR_GUEST_PAGE, EXC_LOAD_GUEST_PAGE, EXC_STORE_GUEST_PAGE};
  endfunction

  // Bare, Sv39 and Sv48, or Sv39x4 and Sv48x4 for hgatp
  function automatic bit satp_mode_valid(xlen_t value);
    return value[63:60] inside {SATP_MODE_BARE, SATP_MODE_SV39, SATP_MODE_SV48};
  endfunction

  // CSR addresses that exist in this core
  function automatic bit csr_exists(logic [11:0] address);
    case (address)
      CSR_FFLAGS, CSR_FRM, CSR_FCSR, CSR_CYCLE, CSR_TIME, CSR_INSTRET,
      CSR_SSTATUS, CSR_SIE, CSR_STVEC, CSR_SCOUNTEREN, CSR_SENVCFG, CSR_SSCRATCH, CSR_SEPC,
      CSR_SCAUSE, CSR_STVAL, CSR_SIP, CSR_SATP,
      CSR_VSSTATUS, CSR_VSIE, CSR_VSTVEC, CSR_VSSCRATCH, CSR_VSEPC, CSR_VSCAUSE, CSR_VSTVAL,
      CSR_VSIP, CSR_VSATP,
      CSR_HSTATUS, CSR_HEDELEG, CSR_HIDELEG, CSR_HIE, CSR_HTIMEDELTA, CSR_HCOUNTEREN, CSR_HGEIE,
      CSR_HENVCFG, CSR_HTVAL, CSR_HIP, CSR_HVIP, CSR_HTINST, CSR_HGATP, CSR_HGEIP,
      CSR_MVENDORID, CSR_MARCHID, CSR_MIMPID, CSR_MHARTID, CSR_MCONFIGPTR,
      CSR_MSTATUS, CSR_MISA, CSR_MEDELEG, CSR_MIDELEG, CSR_MIE, CSR_MTVEC, CSR_MCOUNTEREN,
      CSR_MENVCFG, CSR_MCOUNTINHIBIT, CSR_MSCRATCH, CSR_MEPC, CSR_MCAUSE, CSR_MTVAL, CSR_MIP,
      CSR_MTINST, CSR_MTVAL2, CSR_PMPCFG0, CSR_PMPCFG2, CSR_MCYCLE, CSR_MINSTRET, CSR_MDISPCTL,
      CSR_MBUSERR:
      return 1'b1;
      default: return address >= CSR_PMPADDR0 && address < CSR_PMPADDR0 + 12'(NUM_PMP);
    endcase
  endfunction

  // ==========================================================================
  // MODEL
  // ==========================================================================
  class gct_hyp_model;

    // Mode
    priv_e priv;
    bit    virt;

    // Status
    xlen_t mstatus;
    xlen_t hstatus;
    xlen_t vsstatus;

    // Delegation, enables and pending sources
    xlen_t medeleg;
    xlen_t hedeleg;
    xlen_t mideleg;
    xlen_t hideleg;
    xlen_t mie;
    xlen_t hvip;
    xlen_t mip_written;
    bit    irq_m_ext;
    bit    irq_m_soft;
    bit    irq_m_timer;
    bit    irq_s_ext;
    bit    irq_s_soft;
    bit    irq_s_timer;

    // Trap registers
    xlen_t mtvec;
    xlen_t stvec;
    xlen_t vstvec;
    xlen_t mepc;
    xlen_t sepc;
    xlen_t vsepc;
    xlen_t mcause;
    xlen_t scause;
    xlen_t vscause;
    xlen_t mtval;
    xlen_t stval;
    xlen_t vstval;
    xlen_t mtval2;
    xlen_t mtinst;
    xlen_t htval;
    xlen_t htinst;

    // Other registers the checks read back
    xlen_t mscratch;
    xlen_t sscratch;
    xlen_t vsscratch;
    xlen_t satp;
    xlen_t vsatp;
    xlen_t hgatp;
    xlen_t mcounteren;
    xlen_t scounteren;
    xlen_t hcounteren;
    xlen_t htimedelta;
    xlen_t time_value;

    function new();
      reset();
    endfunction

    function void reset();
      priv        = PRIV_M;
      virt        = 1'b0;
      mstatus     = (XL64 << 32) | (XL64 << 34);
      hstatus     = XL64 << 32;
      vsstatus    = XL64 << 32;
      medeleg     = '0;
      hedeleg     = '0;
      mideleg     = '0;
      hideleg     = '0;
      mie         = '0;
      hvip        = '0;
      mip_written = '0;
      irq_m_ext   = 1'b0;
      irq_m_soft  = 1'b0;
      irq_m_timer = 1'b0;
      irq_s_ext   = 1'b0;
      irq_s_soft  = 1'b0;
      irq_s_timer = 1'b0;
      mtvec       = '0;
      stvec       = '0;
      vstvec      = '0;
      mepc        = '0;
      sepc        = '0;
      vsepc       = '0;
      mcause      = '0;
      scause      = '0;
      vscause     = '0;
      mtval       = '0;
      stval       = '0;
      vstval      = '0;
      mtval2      = '0;
      mtinst      = '0;
      htval       = '0;
      htinst      = '0;
      mscratch    = '0;
      sscratch    = '0;
      vsscratch   = '0;
      satp        = '0;
      vsatp       = '0;
      hgatp       = '0;
      mcounteren  = '0;
      scounteren  = '0;
      hcounteren  = '0;
      htimedelta  = '0;
      time_value  = '0;
    endfunction

    // ------------------------------------------------------------------------
    // Derived state
    // ------------------------------------------------------------------------
    function priv_e mpp();
      return priv_e'(mstatus[ST_MPP+:2]);
    endfunction

    function priv_e ls_priv();
      return (priv == PRIV_M && mstatus[ST_MPRV]) ? mpp() : priv;
    endfunction

    function bit ls_virt();
      if (priv == PRIV_M && mstatus[ST_MPRV]) return mpp() != PRIV_M && mstatus[ST_MPV];
      return virt;
    endfunction

    // VS interrupt bits are always delegated past M
    function xlen_t mideleg_read();
      return mideleg | IRQ_H_BITS;
    endfunction

    function xlen_t mip_read();
      xlen_t value;
      value = mip_written & IRQ_S_BITS;
      value[IRQ_MEI] = irq_m_ext;
      value[IRQ_MSI] = irq_m_soft;
      value[IRQ_MTI] = irq_m_timer;
      value[IRQ_SEI] = value[IRQ_SEI] | irq_s_ext;
      value[IRQ_SSI] = value[IRQ_SSI] | irq_s_soft;
      value[IRQ_STI] = value[IRQ_STI] | irq_s_timer;
      return value | (hvip & IRQ_VS_BITS);
    endfunction

    // A CSRRS or CSRRC starts from the written bits, without the S-level lines
    function xlen_t set_clear_base(logic [11:0] address);
      xlen_t value;
      xlen_t check;
      bit    lines[3];
      lines       = '{irq_s_ext, irq_s_soft, irq_s_timer};
      irq_s_ext   = 1'b0;
      irq_s_soft  = 1'b0;
      irq_s_timer = 1'b0;
      value       = read_csr(address, check);
      irq_s_ext   = lines[0];
      irq_s_soft  = lines[1];
      irq_s_timer = lines[2];
      return value;
    endfunction

    function xlen_t exception_code_of_ecall();
      if (priv == PRIV_U) return xlen_t'(EXC_ECALL_U);
      if (priv == PRIV_S) return virt ? xlen_t'(EXC_ECALL_VS) : xlen_t'(EXC_ECALL_S);
      return xlen_t'(EXC_ECALL_M);
    endfunction

    // ------------------------------------------------------------------------
    // CSR access check
    // ------------------------------------------------------------------------
    // Mode rank: U and VU 0, VS 1, HS 2, M 3, against address bits 9:8
    function access_e csr_access(logic [11:0] address, bit write);
      int unsigned rank;
      int unsigned level;
      int unsigned counter;
      rank  = (priv == PRIV_M) ? 3 : (priv == PRIV_S ? (virt ? 1 : 2) : 0);
      level = address[9:8];
      if (!csr_exists(address)) return ACCESS_ILLEGAL;
      if (write && address[11:10] == 2'b11) return ACCESS_ILLEGAL;
      if (rank < level) return (virt && level <= 2) ? ACCESS_VIRTUAL : ACCESS_ILLEGAL;

      if (address inside {CSR_FFLAGS, CSR_FRM, CSR_FCSR}) begin
        if (mstatus[ST_FS+:2] == 2'b00) return ACCESS_ILLEGAL;
        if (virt && vsstatus[ST_FS+:2] == 2'b00) return ACCESS_ILLEGAL;
      end

      if (address inside {CSR_CYCLE, CSR_TIME, CSR_INSTRET}) begin
        counter = address[1:0];
        if (priv != PRIV_M && !mcounteren[counter]) return ACCESS_ILLEGAL;
        if (virt && !hcounteren[counter]) return ACCESS_VIRTUAL;
        if (priv == PRIV_U && !scounteren[counter])
          return virt ? ACCESS_VIRTUAL : ACCESS_ILLEGAL;
      end

      if (address == CSR_SATP) begin
        if (virt && hstatus[HST_VTVM]) return ACCESS_VIRTUAL;
        if (!virt && priv != PRIV_M && mstatus[ST_TVM]) return ACCESS_ILLEGAL;
      end
      if (address == CSR_HGATP && priv != PRIV_M && mstatus[ST_TVM]) return ACCESS_ILLEGAL;
      return ACCESS_OK;
    endfunction

    // With V=1 the supervisor addresses reach the VS registers
    function logic [11:0] target(logic [11:0] address);
      if (!virt) return address;
      case (address)
        CSR_SSTATUS: return CSR_VSSTATUS;
        CSR_SIE: return CSR_VSIE;
        CSR_STVEC: return CSR_VSTVEC;
        CSR_SSCRATCH: return CSR_VSSCRATCH;
        CSR_SEPC: return CSR_VSEPC;
        CSR_SCAUSE: return CSR_VSCAUSE;
        CSR_STVAL: return CSR_VSTVAL;
        CSR_SIP: return CSR_VSIP;
        CSR_SATP: return CSR_VSATP;
        default: return address;
      endcase
    endfunction

    // ------------------------------------------------------------------------
    // CSR reads: value and the bits that are checked, none when not modelled
    // ------------------------------------------------------------------------
    function xlen_t read_csr(logic [11:0] address, output xlen_t check);
      xlen_t deleg_s;
      check   = '1;
      deleg_s = mideleg_read() & IRQ_S_BITS;
      case (target(address))
        CSR_MSTATUS: begin
          check = MSTATUS_CHECK;
          return mstatus;
        end
        CSR_SSTATUS: begin
          check = SSTATUS_CHECK;
          return mstatus & (SSTATUS_WRITE | (64'h3 << 32));
        end
        CSR_VSSTATUS: begin
          check = SSTATUS_CHECK;
          return vsstatus;
        end
        CSR_HSTATUS: return hstatus;
        CSR_MEDELEG: return medeleg;
        CSR_HEDELEG: return hedeleg;
        CSR_MIDELEG: return mideleg_read();
        CSR_HIDELEG: return hideleg;
        CSR_MIE: return mie;
        CSR_MIP: return mip_read();
        CSR_SIE: return mie & deleg_s;
        CSR_SIP: return mip_read() & deleg_s;
        CSR_HIE: return mie & IRQ_H_BITS;
        CSR_HIP: return mip_read() & IRQ_VS_BITS;
        CSR_HVIP: return hvip;
        CSR_VSIE: return (mie & hideleg) >> 1;
        CSR_VSIP: return (mip_read() & hideleg) >> 1;
        CSR_MTVEC: return mtvec;
        CSR_STVEC: return stvec;
        CSR_VSTVEC: return vstvec;
        CSR_MEPC: return mepc;
        CSR_SEPC: return sepc;
        CSR_VSEPC: return vsepc;
        CSR_MCAUSE: return mcause;
        CSR_SCAUSE: return scause;
        CSR_VSCAUSE: return vscause;
        CSR_MTVAL: return mtval;
        CSR_STVAL: return stval;
        CSR_VSTVAL: return vstval;
        CSR_MTVAL2: return mtval2;
        CSR_MTINST: return mtinst;
        CSR_HTVAL: return htval;
        CSR_HTINST: return htinst;
        CSR_MSCRATCH: return mscratch;
        CSR_SSCRATCH: return sscratch;
        CSR_VSSCRATCH: return vsscratch;
        CSR_SATP: return satp;
        CSR_VSATP: return vsatp;
        CSR_HGATP: return hgatp;
        CSR_MCOUNTEREN: return mcounteren;
        CSR_SCOUNTEREN: return scounteren;
        CSR_HCOUNTEREN: return hcounteren;
        CSR_HTIMEDELTA: return htimedelta;
        CSR_TIME: return virt ? time_value + htimedelta : time_value;
        CSR_HGEIE, CSR_HGEIP: return '0;
        default: begin
          check = '0;
          return '0;
        end
      endcase
    endfunction

    // ------------------------------------------------------------------------
    // CSR writes with the WARL rules of the fields modelled
    // ------------------------------------------------------------------------
    function void write_csr(logic [11:0] address, xlen_t value);
      xlen_t mask;
      case (target(address))
        CSR_MSTATUS: mstatus = (mstatus & ~MSTATUS_WRITE) | (value & MSTATUS_WRITE);
        CSR_SSTATUS: mstatus = (mstatus & ~SSTATUS_WRITE) | (value & SSTATUS_WRITE);
        CSR_VSSTATUS: vsstatus = (vsstatus & ~SSTATUS_WRITE) | (value & SSTATUS_WRITE);
        CSR_HSTATUS: hstatus = (hstatus & ~HSTATUS_WRITE) | (value & HSTATUS_WRITE);
        CSR_MEDELEG: medeleg = value & MEDELEG_WRITE;
        CSR_HEDELEG: hedeleg = value & HEDELEG_WRITE;
        CSR_MIDELEG: mideleg = value & IRQ_S_BITS;
        CSR_HIDELEG: hideleg = value & IRQ_VS_BITS;
        CSR_MIE: mie = value & MIE_WRITE;
        CSR_SIE: begin
          mask = mideleg_read() & IRQ_S_BITS;
          mie  = (mie & ~mask) | (value & mask);
        end
        CSR_HIE: mie = (mie & ~IRQ_H_BITS) | (value & IRQ_H_BITS);
        CSR_VSIE: mie = (mie & ~hideleg) | ((value << 1) & hideleg);
        CSR_MIP: begin
          mip_written = (mip_written & ~IRQ_S_BITS) | (value & IRQ_S_BITS);
          hvip[IRQ_VSSI] = value[IRQ_VSSI];
        end
        CSR_SIP: begin
          if (mideleg[IRQ_SSI]) mip_written[IRQ_SSI] = value[IRQ_SSI];
        end
        CSR_HIP: hvip[IRQ_VSSI] = value[IRQ_VSSI];
        CSR_HVIP: hvip = value & IRQ_VS_BITS;
        CSR_VSIP: begin
          if (hideleg[IRQ_VSSI]) hvip[IRQ_VSSI] = value[IRQ_SSI];
        end
        CSR_MTVEC: mtvec = value & ~64'h2;
        CSR_STVEC: stvec = value & ~64'h2;
        CSR_VSTVEC: vstvec = value & ~64'h2;
        CSR_MEPC: mepc = value & ~64'h1;
        CSR_SEPC: sepc = value & ~64'h1;
        CSR_VSEPC: vsepc = value & ~64'h1;
        CSR_MCAUSE: mcause = value;
        CSR_SCAUSE: scause = value;
        CSR_VSCAUSE: vscause = value;
        CSR_MTVAL: mtval = value;
        CSR_STVAL: stval = value;
        CSR_VSTVAL: vstval = value;
        CSR_MTVAL2: mtval2 = value;
        CSR_MTINST: mtinst = value;
        CSR_HTVAL: htval = value;
        CSR_HTINST: htinst = value;
        CSR_MSCRATCH: mscratch = value;
        CSR_SSCRATCH: sscratch = value;
        CSR_VSSCRATCH: vsscratch = value;
        CSR_SATP: if (satp_mode_valid(value)) satp = value;
        CSR_VSATP: begin
          // Through satp a bad mode drops the whole write, through vsatp only the mode
          if (satp_mode_valid(value)) vsatp = value;
          else if (address == CSR_VSATP) vsatp = {vsatp[63:60], value[59:0]};
        end
        CSR_HGATP: begin
          mask  = HGATP_VMID | HGATP_PPN | (satp_mode_valid(value) ? HGATP_MODE : '0);
          hgatp = (hgatp & ~mask) | (value & mask);
        end
        CSR_MCOUNTEREN: mcounteren = value & 64'h7;
        CSR_SCOUNTEREN: scounteren = value & 64'h7;
        CSR_HCOUNTEREN: hcounteren = value & 64'h7;
        CSR_HTIMEDELTA: htimedelta = value;
        CSR_FFLAGS, CSR_FRM, CSR_FCSR: fp_dirty();
        default: ;
      endcase
    endfunction

    // An FP CSR write, FP register write or flag marks both FS fields in V=1
    function void fp_dirty();
      mstatus[ST_FS+:2] = 2'b11;
      if (virt) vsstatus[ST_FS+:2] = 2'b11;
    endfunction

    // A change of vsatp.MODE or hgatp.MODE to or from Bare fences every VMID
    function bit bare_change(logic [11:0] address, xlen_t value);
      xlen_t old_value;
      if (address == CSR_VSATP || (address == CSR_SATP && virt)) old_value = vsatp;
      else if (address == CSR_HGATP) old_value = hgatp;
      else return 1'b0;
      if (!satp_mode_valid(value)) return 1'b0;
      return (old_value[63:60] == SATP_MODE_BARE) != (value[63:60] == SATP_MODE_BARE);
    endfunction

    // ------------------------------------------------------------------------
    // Trap entry
    // ------------------------------------------------------------------------
    function level_e exception_level(int unsigned cause);
      if (priv == PRIV_M || !medeleg[cause]) return LEVEL_M;
      if (virt && hedeleg[cause]) return LEVEL_VS;
      return LEVEL_HS;
    endfunction

    // Writes the trap registers of the level and returns the new pc
    function vaddr_t enter_trap(level_e level, bit interrupt, int unsigned code, vaddr_t epc,
                                xlen_t tval, bit gva, xlen_t tval2, xlen_t tinst);
      xlen_t  cause;
      vaddr_t vector;
      cause = (interrupt ? CAUSE_IRQ : '0) | xlen_t'(code);
      case (level)
        LEVEL_M: begin
          mcause               = cause;
          mepc                 = epc;
          mtval                = tval;
          mtval2               = tval2;
          mtinst               = tinst;
          mstatus[ST_MPIE]     = mstatus[ST_MIE];
          mstatus[ST_MIE]      = 1'b0;
          mstatus[ST_MPP+:2]   = priv;
          mstatus[ST_MPV]      = virt;
          mstatus[ST_GVA]      = gva;
          vector               = mtvec & TVEC_BASE;
          if (interrupt && mtvec[0]) vector += 4 * code;
          priv                 = PRIV_M;
          virt                 = 1'b0;
        end
        LEVEL_HS: begin
          scause               = cause;
          sepc                 = epc;
          stval                = tval;
          htval                = tval2;
          htinst               = tinst;
          mstatus[ST_SPIE]     = mstatus[ST_SIE];
          mstatus[ST_SIE]      = 1'b0;
          mstatus[ST_SPP]      = (priv == PRIV_S);
          if (virt) hstatus[HST_SPVP] = (priv == PRIV_S);
          hstatus[HST_SPV]     = virt;
          hstatus[HST_GVA]     = gva;
          vector               = stvec & TVEC_BASE;
          if (interrupt && stvec[0]) vector += 4 * code;
          priv                 = PRIV_S;
          virt                 = 1'b0;
        end
        default: begin
          // VS-level interrupts carry the supervisor codes
          if (interrupt) begin
            code  = code - 1;
            cause = CAUSE_IRQ | xlen_t'(code);
          end
          vscause              = cause;
          vsepc                = epc;
          vstval               = tval;
          vsstatus[ST_SPIE]    = vsstatus[ST_SIE];
          vsstatus[ST_SIE]     = 1'b0;
          vsstatus[ST_SPP]     = (priv == PRIV_S);
          vector               = vstvec & TVEC_BASE;
          if (interrupt && vstvec[0]) vector += 4 * code;
          priv                 = PRIV_S;
          virt                 = 1'b1;
        end
      endcase
      return vector;
    endfunction

    // htval and htinst come only with a guest-page fault
    function vaddr_t take_exception(int unsigned cause, vaddr_t epc, xlen_t tval, bit gva,
                                    xlen_t gpa_shift, bit pte_read, output level_e level);
      xlen_t tval2;
      xlen_t tinst;
      level = exception_level(cause);
      tval2 = guest_page_fault(cause) ? gpa_shift : '0;
      tinst = (guest_page_fault(cause) && pte_read) ? xlen_t'(TINST_PTE_READ) : '0;
      return enter_trap(level, 1'b0, cause, epc, tval, gva, tval2, tinst);
    endfunction

    // ------------------------------------------------------------------------
    // Interrupts
    // ------------------------------------------------------------------------
    function bit pick(xlen_t pending, output int unsigned code);
      foreach (IRQ_ORDER[i]) begin
        if (pending[IRQ_ORDER[i]]) begin
          code = IRQ_ORDER[i];
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Those to M first, then HS, then VS
    function bit select_interrupt(output level_e level, output int unsigned code);
      xlen_t pending;
      xlen_t deleg;
      bit    m_enabled;
      bit    hs_enabled;
      bit    vs_enabled;
      pending    = mip_read() & mie;
      deleg      = mideleg_read();
      m_enabled  = priv != PRIV_M || mstatus[ST_MIE];
      hs_enabled = priv != PRIV_M && (virt || priv == PRIV_U || mstatus[ST_SIE]);
      vs_enabled = virt && (priv == PRIV_U || vsstatus[ST_SIE]);
      level      = LEVEL_M;
      code       = 0;
      if (m_enabled && pick(pending & ~deleg, code)) return 1'b1;
      level = LEVEL_HS;
      if (hs_enabled && pick(pending & deleg & ~hideleg, code)) return 1'b1;
      level = LEVEL_VS;
      if (vs_enabled && pick(pending & deleg & hideleg, code)) return 1'b1;
      return 1'b0;
    endfunction

    function vaddr_t take_interrupt(level_e level, int unsigned code, vaddr_t epc);
      return enter_trap(level, 1'b1, code, epc, '0, 1'b0, '0, '0);
    endfunction

    // WFI completes once an interrupt is pending and enabled in mie
    function bit wfi_wakes();
      return (mip_read() & mie) != '0;
    endfunction

    // ------------------------------------------------------------------------
    // Returns
    // ------------------------------------------------------------------------
    function vaddr_t mret();
      priv_e previous;
      bit    previous_virt;
      previous             = mpp();
      previous_virt        = mstatus[ST_MPV];
      mstatus[ST_MIE]      = mstatus[ST_MPIE];
      mstatus[ST_MPIE]     = 1'b1;
      mstatus[ST_MPP+:2]   = PRIV_U;
      mstatus[ST_MPV]      = 1'b0;
      if (previous != PRIV_M) mstatus[ST_MPRV] = 1'b0;
      priv = previous;
      virt = previous_virt && previous != PRIV_M;
      return mepc;
    endfunction

    function vaddr_t sret();
      if (virt) begin
        priv               = vsstatus[ST_SPP] ? PRIV_S : PRIV_U;
        vsstatus[ST_SIE]   = vsstatus[ST_SPIE];
        vsstatus[ST_SPIE]  = 1'b1;
        vsstatus[ST_SPP]   = 1'b0;
        return vsepc;
      end
      priv              = mstatus[ST_SPP] ? PRIV_S : PRIV_U;
      virt              = hstatus[HST_SPV];
      hstatus[HST_SPV]  = 1'b0;
      mstatus[ST_SIE]   = mstatus[ST_SPIE];
      mstatus[ST_SPIE]  = 1'b1;
      mstatus[ST_SPP]   = 1'b0;
      mstatus[ST_MPRV]  = 1'b0;
      return sepc;
    endfunction

  endclass

endpackage

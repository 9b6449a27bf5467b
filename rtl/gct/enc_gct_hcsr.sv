// Hypervisor and VS CSRs of the CSR file, with their trap and return updates.
module enc_gct_hcsr
  import enc_pkg::*;
  import enc_gct_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic [63:0]             time_i,

  // CSR READ IN EX
  input  logic [11:0]             read_addr_i,     // supervisor aliases already sent to the VS CSRs
  output xlen_t                   read_data_o,
  output logic                    read_hit_o,

  // CSR WRITE
  input  logic                    write_valid_i,   // one cycle after the op's EX
  input  logic [11:0]             write_addr_i,
  input  logic                    write_alias_i,   // written through satp in V=1
  input  xlen_t                   write_data_i,

  // TRAP ENTRY AND RETURN
  input  priv_e                   priv_i,
  input  logic                    virt_i,
  input  logic                    trap_i,
  input  trap_target_e            trap_target_i,
  input  logic                    trap_irq_i,
  input  logic [4:0]              trap_code_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  vaddr_t                  trap_epc_i,      // always even
  /* verilator lint_on UNUSEDSIGNAL */
  input  xlen_t                   trap_tval_i,
  input  hyp_trap_t               trap_htrap_i,    // zero but for guest-page faults and GVA
  input  logic                    sret_i,

  // STATE
  output logic [SATP_PPN_W-1:0]   hgatp_ppn_o,
  output logic [VMID_W-1:0]       hgatp_vmid_o,
  output logic [3:0]              hgatp_mode_o,
  output logic [3:0]              vsatp_mode_o,
  output logic [ASID_W-1:0]       vsatp_asid_o,
  output logic [SATP_PPN_W-1:0]   vsatp_ppn_o,
  output logic                    spv_o,
  output logic                    spvp_o,
  output logic                    hu_o,
  output logic                    vtvm_o,
  output logic                    vtw_o,
  output logic                    vtsr_o,
  output logic [2:0]              hcounteren_o,
  output logic [IRQ_BUS_ERR:0]    hideleg_o,
  output logic [23:0]             hedeleg_o,
  output xlen_t                   vstvec_o,
  output xlen_t                   vsepc_o,
  output logic [63:0]             guest_time_o
);

  // ==========================================================================
  // FIELD MASKS
  // ==========================================================================
  localparam logic [23:0] HEDELEG_MASK = 24'h0C_B1FF;
  localparam logic [IRQ_BUS_ERR:0] VS_IRQ_MASK = 17'h0_0444;  // VSSI, VSTI, VSEI

  // ==========================================================================
  // REGISTERS
  // ==========================================================================
  // hstatus
  logic                    spv_q;
  logic                    spvp_q;
  logic                    gva_q;
  logic                    hu_q;
  logic                    vtvm_q;
  logic                    vtw_q;
  logic                    vtsr_q;

  logic [23:0]             hedeleg_q;
  logic [IRQ_BUS_ERR:0]    hideleg_q;
  logic [2:0]              hcounteren_q;
  logic [63:0]             htimedelta_q;
  logic [63:0]             guest_time_q;
  xlen_t                   htval_q;
  xlen_t                   htinst_q;
  xlen_t                   mtval2_q;
  xlen_t                   mtinst_q;
  logic [3:0]              hgatp_mode_q;
  logic [VMID_W-1:0]       hgatp_vmid_q;
  logic [SATP_PPN_W-1:0]   hgatp_ppn_q;

  // VS CSRs
  xlen_t                   vstvec_q;
  xlen_t                   vsscratch_q;
  xlen_t                   vsepc_q;
  xlen_t                   vscause_q;
  xlen_t                   vstval_q;
  logic [3:0]              vsatp_mode_q;
  logic [ASID_W-1:0]       vsatp_asid_q;
  logic [SATP_PPN_W-1:0]   vsatp_ppn_q;

  xlen_t                   hstatus;
  xlen_t                   htinst_trap;
  logic                    vsatp_mode_ok;
  logic                    hgatp_mode_ok;

  // ==========================================================================
  // READ
  // ==========================================================================
  always_comb begin
    hstatus        = '0;
    hstatus[6]     = gva_q;
    hstatus[7]     = spv_q;
    hstatus[8]     = spvp_q;
    hstatus[9]     = hu_q;
    hstatus[20]    = vtvm_q;
    hstatus[21]    = vtw_q;
    hstatus[22]    = vtsr_q;
    hstatus[33:32] = 2'd2;  // VSXL
  end

  always_comb begin
    read_data_o = '0;
    read_hit_o  = 1'b1;
    case (read_addr_i)
      CSR_HSTATUS:    read_data_o = hstatus;
      CSR_HEDELEG:    read_data_o = XLEN'(hedeleg_q);
      CSR_HIDELEG:    read_data_o = XLEN'(hideleg_q);
      CSR_HCOUNTEREN: read_data_o = XLEN'(hcounteren_q);
      CSR_HTIMEDELTA: read_data_o = htimedelta_q;
      CSR_HTVAL:      read_data_o = htval_q;
      CSR_HTINST:     read_data_o = htinst_q;
      CSR_HGATP:      read_data_o = {hgatp_mode_q, 2'b00, hgatp_vmid_q, hgatp_ppn_q};
      CSR_HENVCFG:    read_data_o = '0;
      CSR_HGEIE:      read_data_o = '0;
      CSR_HGEIP:      read_data_o = '0;
      CSR_VSTVEC:     read_data_o = vstvec_q;
      CSR_VSSCRATCH:  read_data_o = vsscratch_q;
      CSR_VSEPC:      read_data_o = vsepc_q;
      CSR_VSCAUSE:    read_data_o = vscause_q;
      CSR_VSTVAL:     read_data_o = vstval_q;
      CSR_VSATP:      read_data_o = {vsatp_mode_q, vsatp_asid_q, vsatp_ppn_q};
      CSR_MTVAL2:     read_data_o = mtval2_q;
      CSR_MTINST:     read_data_o = mtinst_q;
      default:        read_hit_o = 1'b0;
    endcase
  end

  // ==========================================================================
  // WRITE RULES
  // ==========================================================================
  // A vsatp or hgatp write with a mode not built keeps the mode and takes the
  // other fields. Through satp in V=1 the whole write is dropped instead.
  assign vsatp_mode_ok = write_data_i[63:60] inside {SATP_MODE_BARE, SATP_MODE_SV39, SATP_MODE_SV48};
  assign hgatp_mode_ok = write_data_i[63:60] inside {SATP_MODE_BARE, HGATP_MODE_SV39X4,
                                                     HGATP_MODE_SV48X4};

  assign htinst_trap = trap_htrap_i.pte_read ? XLEN'(TINST_PTE_READ) : '0;

  // ==========================================================================
  // STATE UPDATE
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spv_q        <= 1'b0;
      spvp_q       <= 1'b0;
      gva_q        <= 1'b0;
      hu_q         <= 1'b0;
      vtvm_q       <= 1'b0;
      vtw_q        <= 1'b0;
      vtsr_q       <= 1'b0;
      hedeleg_q    <= '0;
      hideleg_q    <= '0;
      hcounteren_q <= '0;
      htimedelta_q <= '0;
      htval_q      <= '0;
      htinst_q     <= '0;
      mtval2_q     <= '0;
      mtinst_q     <= '0;
      hgatp_mode_q <= SATP_MODE_BARE;
      hgatp_vmid_q <= '0;
      hgatp_ppn_q  <= '0;
      vstvec_q     <= '0;
      vsscratch_q  <= '0;
      vsepc_q      <= '0;
      vscause_q    <= '0;
      vstval_q     <= '0;
      vsatp_mode_q <= SATP_MODE_BARE;
      vsatp_asid_q <= '0;
      vsatp_ppn_q  <= '0;
    end else begin
      // CSR write, one cycle after the op's EX
      if (write_valid_i) begin
        case (write_addr_i)
          CSR_HSTATUS: begin
            gva_q  <= write_data_i[6];
            spv_q  <= write_data_i[7];
            spvp_q <= write_data_i[8];
            hu_q   <= write_data_i[9];
            vtvm_q <= write_data_i[20];
            vtw_q  <= write_data_i[21];
            vtsr_q <= write_data_i[22];
          end
          CSR_HEDELEG:    hedeleg_q <= write_data_i[23:0] & HEDELEG_MASK;
          CSR_HIDELEG:    hideleg_q <= write_data_i[IRQ_BUS_ERR:0] & VS_IRQ_MASK;
          CSR_HCOUNTEREN: hcounteren_q <= write_data_i[2:0];
          CSR_HTIMEDELTA: htimedelta_q <= write_data_i;
          CSR_HTVAL:      htval_q <= write_data_i;
          CSR_HTINST:     htinst_q <= write_data_i;
          CSR_HGATP: begin
            if (hgatp_mode_ok) begin
              hgatp_mode_q <= write_data_i[63:60];
            end
            hgatp_vmid_q <= write_data_i[57:44];
            hgatp_ppn_q  <= {write_data_i[43:2], 2'b00};
          end
          CSR_VSTVEC:    vstvec_q <= {write_data_i[63:2], 1'b0, write_data_i[0]};
          CSR_VSSCRATCH: vsscratch_q <= write_data_i;
          CSR_VSEPC:     vsepc_q <= {write_data_i[63:1], 1'b0};
          CSR_VSCAUSE:   vscause_q <= write_data_i;
          CSR_VSTVAL:    vstval_q <= write_data_i;
          CSR_VSATP: begin
            if (vsatp_mode_ok) begin
              vsatp_mode_q <= write_data_i[63:60];
            end
            if (vsatp_mode_ok || !write_alias_i) begin
              vsatp_asid_q <= write_data_i[59:44];
              vsatp_ppn_q  <= write_data_i[43:0];
            end
          end
          CSR_MTVAL2: mtval2_q <= write_data_i;
          CSR_MTINST: mtinst_q <= write_data_i;
          default: ;
        endcase
      end

      // Trap entry
      if (trap_i) begin
        case (trap_target_i)
          TRAP_VS: begin
            vsepc_q   <= {trap_epc_i[63:1], 1'b0};
            vscause_q <= {trap_irq_i, 58'b0, trap_code_i};
            vstval_q  <= trap_tval_i;
          end
          TRAP_HS: begin
            htval_q  <= trap_htrap_i.gpa_shift;
            htinst_q <= htinst_trap;
            spv_q    <= virt_i;
            gva_q    <= trap_htrap_i.gva;
            if (virt_i) begin
              spvp_q <= (priv_i != PRIV_U);
            end
          end
          default: begin
            mtval2_q <= trap_htrap_i.gpa_shift;
            mtinst_q <= htinst_trap;
          end
        endcase
      end

      // SRET outside V=1 takes SPV into V and clears it
      if (sret_i && !virt_i) begin
        spv_q <= 1'b0;
      end
    end
  end

  // Time seen in V=1, registered to keep the add off the CSR read path. It
  // lags the time input by one cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guest_time_q <= '0;
    end else begin
      guest_time_q <= prefix_sum(time_i, htimedelta_q, 1'b0);
    end
  end

  // ==========================================================================
  // OUTPUTS
  // ==========================================================================
  assign hgatp_ppn_o  = hgatp_ppn_q;
  assign hgatp_vmid_o = hgatp_vmid_q;
  assign hgatp_mode_o = hgatp_mode_q;
  assign vsatp_mode_o = vsatp_mode_q;
  assign vsatp_asid_o = vsatp_asid_q;
  assign vsatp_ppn_o  = vsatp_ppn_q;
  assign spv_o        = spv_q;
  assign spvp_o       = spvp_q;
  assign hu_o         = hu_q;
  assign vtvm_o       = vtvm_q;
  assign vtw_o        = vtw_q;
  assign vtsr_o       = vtsr_q;
  assign hcounteren_o = hcounteren_q;
  assign hideleg_o    = hideleg_q;
  assign hedeleg_o    = hedeleg_q;
  assign vstvec_o     = vstvec_q;
  assign vsepc_o      = vsepc_q;
  assign guest_time_o = guest_time_q;

endmodule

// Privilege, virtualization mode, mstatus and vsstatus fields and FP CSRs of the CSR file.
module enc_gct_csr_status
  import enc_pkg::*;
  import enc_gct_pkg::*;
(
  input  logic                clk_i,
  input  logic                rst_ni,

  // CSR WRITE
  input  logic                write_valid_i,   // one cycle after the op's EX
  input  logic [11:0]         write_addr_i,    // supervisor aliases already sent to the VS CSRs
  // Only the status and FP fields of the write data are read
  /* verilator lint_off UNUSEDSIGNAL */
  input  xlen_t               write_data_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // TRAP ENTRY AND RETURN
  input  logic                trap_i,
  input  trap_target_e        trap_target_i,
  input  logic                trap_gva_i,
  input  logic                mret_i,
  input  logic                sret_i,
  input  logic                spv_i,           // hstatus.SPV

  // COMPLETION
  input  logic [4:0]          fflags_i,
  input  logic                fp_dirty_i,

  // STATE
  output xlen_t               mstatus_o,
  output xlen_t               vsstatus_o,
  output priv_e               priv_o,
  output logic                virt_o,
  output logic                sie_o,
  output logic                mie_o,
  output logic                vs_sie_o,
  output logic [1:0]          mpp_o,
  output logic                mpv_o,
  output logic [1:0]          fs_o,
  output logic [1:0]          vs_fs_o,
  output logic                mprv_o,
  output logic                sum_o,
  output logic                mxr_o,
  output logic                vs_sum_o,
  output logic                vs_mxr_o,
  output logic                tvm_o,
  output logic                tw_o,
  output logic                tsr_o,
  output logic [4:0]          fflags_o,
  output logic [2:0]          frm_o
);

  // ==========================================================================
  // REGISTERS
  // ==========================================================================
  priv_e       priv_q;
  logic        virt_q;
  logic        sie_q;
  logic        mie_q;
  logic        spie_q;
  logic        mpie_q;
  logic        spp_q;
  logic [1:0]  mpp_q;
  logic [1:0]  fs_q;
  logic        mprv_q;
  logic        sum_q;
  logic        mxr_q;
  logic        tvm_q;
  logic        tw_q;
  logic        tsr_q;
  logic        gva_q;
  logic        mpv_q;
  logic [4:0]  fflags_q;
  logic [2:0]  frm_q;

  // vsstatus
  logic        vs_sie_q;
  logic        vs_spie_q;
  logic        vs_spp_q;
  logic [1:0]  vs_fs_q;
  logic        vs_sum_q;
  logic        vs_mxr_q;

  logic [1:0]  mpp_written;
  logic        fp_written;

  // ==========================================================================
  // STATUS VIEWS
  // ==========================================================================
  always_comb begin
    mstatus_o        = '0;
    mstatus_o[1]     = sie_q;
    mstatus_o[3]     = mie_q;
    mstatus_o[5]     = spie_q;
    mstatus_o[7]     = mpie_q;
    mstatus_o[8]     = spp_q;
    mstatus_o[12:11] = mpp_q;
    mstatus_o[14:13] = fs_q;
    mstatus_o[17]    = mprv_q;
    mstatus_o[18]    = sum_q;
    mstatus_o[19]    = mxr_q;
    mstatus_o[20]    = tvm_q;
    mstatus_o[21]    = tw_q;
    mstatus_o[22]    = tsr_q;
    mstatus_o[33:32] = 2'd2;
    mstatus_o[35:34] = 2'd2;
    mstatus_o[38]    = gva_q;
    mstatus_o[39]    = mpv_q;
    mstatus_o[63]    = (fs_q == 2'b11);
  end

  always_comb begin
    vsstatus_o        = '0;
    vsstatus_o[1]     = vs_sie_q;
    vsstatus_o[5]     = vs_spie_q;
    vsstatus_o[8]     = vs_spp_q;
    vsstatus_o[14:13] = vs_fs_q;
    vsstatus_o[18]    = vs_sum_q;
    vsstatus_o[19]    = vs_mxr_q;
    vsstatus_o[33:32] = 2'd2;
    vsstatus_o[63]    = (vs_fs_q == 2'b11);
  end

  // An MPP write of 2 selects U, as the reference simulator does
  assign mpp_written = (write_data_i[12:11] == 2'b10) ? 2'(PRIV_U) : write_data_i[12:11];
  assign fp_written  = write_valid_i && (write_addr_i inside {CSR_FFLAGS, CSR_FRM, CSR_FCSR});

  // ==========================================================================
  // STATE UPDATE
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priv_q    <= PRIV_M;
      virt_q    <= 1'b0;
      sie_q     <= 1'b0;
      mie_q     <= 1'b0;
      spie_q    <= 1'b0;
      mpie_q    <= 1'b0;
      spp_q     <= 1'b0;
      mpp_q     <= 2'b00;
      fs_q      <= 2'b00;
      mprv_q    <= 1'b0;
      sum_q     <= 1'b0;
      mxr_q     <= 1'b0;
      tvm_q     <= 1'b0;
      tw_q      <= 1'b0;
      tsr_q     <= 1'b0;
      gva_q     <= 1'b0;
      mpv_q     <= 1'b0;
      fflags_q  <= '0;
      frm_q     <= '0;
      vs_sie_q  <= 1'b0;
      vs_spie_q <= 1'b0;
      vs_spp_q  <= 1'b0;
      vs_fs_q   <= 2'b00;
      vs_sum_q  <= 1'b0;
      vs_mxr_q  <= 1'b0;
    end else begin
      // Accrued flags at completion
      if (fflags_i != '0) begin
        fflags_q <= fflags_q | fflags_i;
      end
      if (fp_dirty_i && fs_q != 2'b00) begin
        fs_q <= 2'b11;
      end
      if (fp_dirty_i && virt_q && vs_fs_q != 2'b00) begin
        vs_fs_q <= 2'b11;
      end

      // FP CSR writes dirty both FS fields in V=1
      if (fp_written) begin
        fs_q <= 2'b11;
        if (virt_q) begin
          vs_fs_q <= 2'b11;
        end
      end

      // CSR write
      if (write_valid_i) begin
        case (write_addr_i)
          CSR_FFLAGS: fflags_q <= write_data_i[4:0];
          CSR_FRM:    frm_q <= write_data_i[2:0];
          CSR_FCSR: begin
            fflags_q <= write_data_i[4:0];
            frm_q    <= write_data_i[7:5];
          end
          CSR_SSTATUS: begin
            sie_q  <= write_data_i[1];
            spie_q <= write_data_i[5];
            spp_q  <= write_data_i[8];
            fs_q   <= write_data_i[14:13];
            sum_q  <= write_data_i[18];
            mxr_q  <= write_data_i[19];
          end
          CSR_VSSTATUS: begin
            vs_sie_q  <= write_data_i[1];
            vs_spie_q <= write_data_i[5];
            vs_spp_q  <= write_data_i[8];
            vs_fs_q   <= write_data_i[14:13];
            vs_sum_q  <= write_data_i[18];
            vs_mxr_q  <= write_data_i[19];
          end
          CSR_MSTATUS: begin
            sie_q  <= write_data_i[1];
            mie_q  <= write_data_i[3];
            spie_q <= write_data_i[5];
            mpie_q <= write_data_i[7];
            spp_q  <= write_data_i[8];
            mpp_q  <= mpp_written;
            fs_q   <= write_data_i[14:13];
            mprv_q <= write_data_i[17];
            sum_q  <= write_data_i[18];
            mxr_q  <= write_data_i[19];
            tvm_q  <= write_data_i[20];
            tw_q   <= write_data_i[21];
            tsr_q  <= write_data_i[22];
            gva_q  <= write_data_i[38];
            mpv_q  <= write_data_i[39];
          end
          default: ;
        endcase
      end

      // Trap entry
      if (trap_i) begin
        case (trap_target_i)
          TRAP_VS: begin
            vs_spp_q  <= (priv_q != PRIV_U);
            vs_spie_q <= vs_sie_q;
            vs_sie_q  <= 1'b0;
            priv_q    <= PRIV_S;
          end
          TRAP_HS: begin
            spp_q  <= (priv_q != PRIV_U);
            spie_q <= sie_q;
            sie_q  <= 1'b0;
            priv_q <= PRIV_S;
            virt_q <= 1'b0;
          end
          default: begin
            mpp_q  <= 2'(priv_q);
            mpie_q <= mie_q;
            mie_q  <= 1'b0;
            mpv_q  <= virt_q;
            gva_q  <= trap_gva_i;
            priv_q <= PRIV_M;
            virt_q <= 1'b0;
          end
        endcase
      end

      // Returns. V follows MPV only when MPP is not M.
      if (mret_i) begin
        priv_q <= priv_e'(mpp_q);
        virt_q <= mpv_q && (mpp_q != 2'(PRIV_M));
        mie_q  <= mpie_q;
        mpie_q <= 1'b1;
        mpp_q  <= 2'(PRIV_U);
        mpv_q  <= 1'b0;
        if (mpp_q != 2'(PRIV_M)) begin
          mprv_q <= 1'b0;
        end
      end
      if (sret_i && virt_q) begin
        priv_q    <= vs_spp_q ? PRIV_S : PRIV_U;
        vs_sie_q  <= vs_spie_q;
        vs_spie_q <= 1'b1;
        vs_spp_q  <= 1'b0;
      end else if (sret_i) begin
        priv_q <= spp_q ? PRIV_S : PRIV_U;
        virt_q <= spv_i;
        sie_q  <= spie_q;
        spie_q <= 1'b1;
        spp_q  <= 1'b0;
        mprv_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // OUTPUTS
  // ==========================================================================
  assign priv_o   = priv_q;
  assign virt_o   = virt_q;
  assign sie_o    = sie_q;
  assign mie_o    = mie_q;
  assign vs_sie_o = vs_sie_q;
  assign mpp_o    = mpp_q;
  assign mpv_o    = mpv_q;
  assign fs_o     = fs_q;
  assign vs_fs_o  = vs_fs_q;
  assign mprv_o   = mprv_q;
  assign sum_o    = sum_q;
  assign mxr_o    = mxr_q;
  assign vs_sum_o = vs_sum_q;
  assign vs_mxr_o = vs_mxr_q;
  assign tvm_o    = tvm_q;
  assign tw_o     = tw_q;
  assign tsr_o    = tsr_q;
  assign fflags_o = fflags_q;
  assign frm_o    = frm_q;

endmodule

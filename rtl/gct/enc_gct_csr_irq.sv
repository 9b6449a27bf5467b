// Interrupt pending bits, bus error record, interrupt select and trap targets of the CSR file.
module enc_gct_csr_irq
  import enc_pkg::*;
  import enc_gct_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  irq_m_ext_i,
  input  logic                  irq_s_ext_i,
  input  logic                  irq_m_timer_i,
  input  logic                  irq_m_soft_i,
  input  logic                  irq_s_timer_i,
  input  logic                  irq_s_soft_i,
  input  bus_err_t              bus_err_i,

  // PRIVILEGE, ENABLES AND VECTORS
  input  priv_e                 priv_i,
  input  logic                  virt_i,
  input  logic                  mie_i,
  input  logic                  sie_i,
  input  logic                  vs_sie_i,        // vsstatus.SIE
  input  logic [IRQ_BUS_ERR:0]  irq_enable_i,    // mie
  input  logic [11:0]           mideleg_i,       // writable bits only
  input  logic [IRQ_BUS_ERR:0]  hideleg_i,
  input  logic [23:0]           medeleg_i,
  input  logic [23:0]           hedeleg_i,
  input  xlen_t                 mtvec_i,
  input  xlen_t                 stvec_i,
  input  xlen_t                 vstvec_i,

  // CSR WRITE
  input  logic                  csr_write_i,     // in the op's EX
  input  logic                  write_valid_i,   // one cycle later
  input  logic [11:0]           write_addr_i,
  input  xlen_t                 write_data_i,

  // TRAP
  input  logic                  trap_irq_i,
  input  logic [4:0]            exc_code_i,      // cause of the recorded exception
  output trap_target_e          target_o,
  output vaddr_t                exc_pc_o,
  output vaddr_t                irq_pc_o,

  // READ VIEWS
  output logic [11:0]           irq_pending_o,
  output logic [11:0]           irq_written_o,   // pending bits without the inputs
  output logic [IRQ_BUS_ERR:0]  mip_o,
  output bus_err_t              bus_err_o,       // mbuserr

  // INTERRUPTS
  output logic                  irq_valid_o,
  output logic [4:0]            irq_code_o,
  output logic                  irq_wake_o
);

  localparam int unsigned IRQ_W = IRQ_BUS_ERR + 1;

  // ==========================================================================
  // PENDING BITS
  // ==========================================================================
  logic             ssip_q;
  logic             stip_q;
  logic             seip_q;
  logic             vssip_q;         // also hvip.VSSIP
  logic             vstip_q;         // hvip.VSTIP
  logic             vseip_q;         // hvip.VSEIP
  bus_err_t         bus_err_q;
  logic             bus_err_seen_q;  // record was valid when the clearing write read it
  logic [11:0]      irq_pending;
  logic [IRQ_W-1:0] mip;
  logic [IRQ_W-1:0] sup_delegated;

  // Interrupt inputs are registered once, to keep them off the trap path
  logic m_ext_q;
  logic s_ext_q;
  logic m_timer_q;
  logic m_soft_q;
  logic s_timer_q;
  logic s_soft_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_ext_q   <= 1'b0;
      s_ext_q   <= 1'b0;
      m_timer_q <= 1'b0;
      m_soft_q  <= 1'b0;
      s_timer_q <= 1'b0;
      s_soft_q  <= 1'b0;
    end else begin
      m_ext_q   <= irq_m_ext_i;
      s_ext_q   <= irq_s_ext_i;
      m_timer_q <= irq_m_timer_i;
      m_soft_q  <= irq_m_soft_i;
      s_timer_q <= irq_s_timer_i;
      s_soft_q  <= irq_s_soft_i;
    end
  end

  // Each supervisor bit reads as the written bit ORed with its input. The
  // VS bits come from hvip alone.
  assign irq_pending = {m_ext_q, vseip_q, seip_q | s_ext_q, 1'b0, m_timer_q, vstip_q,
                        stip_q | s_timer_q, 1'b0, m_soft_q, vssip_q, ssip_q | s_soft_q, 1'b0};
  assign mip           = {bus_err_q.valid, 4'b0, irq_pending};
  assign sup_delegated = IRQ_W'(mideleg_i);

  // A write clears the bus error record only when the record it read was
  // valid, so a record that arrives between the read and the write survives
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_err_seen_q <= 1'b0;
    end else if (csr_write_i) begin
      bus_err_seen_q <= bus_err_q.valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ssip_q    <= 1'b0;
      stip_q    <= 1'b0;
      seip_q    <= 1'b0;
      vssip_q   <= 1'b0;
      vstip_q   <= 1'b0;
      vseip_q   <= 1'b0;
      bus_err_q <= '0;
    end else begin
      // Bus error record, kept until software clears it
      if (write_valid_i && write_addr_i == CSR_MBUSERR && bus_err_seen_q) begin
        bus_err_q <= bus_err_i.valid ? bus_err_i : '0;
      end else if (!bus_err_q.valid && bus_err_i.valid) begin
        bus_err_q <= bus_err_i;
      end

      // CSR write, one cycle after the op's EX
      if (write_valid_i) begin
        case (write_addr_i)
          CSR_SIP: begin
            if (mideleg_i[IRQ_SSI]) begin
              ssip_q <= write_data_i[IRQ_SSI];
            end
          end
          CSR_MIP: begin
            ssip_q  <= write_data_i[IRQ_SSI];
            vssip_q <= write_data_i[IRQ_VSSI];
            stip_q  <= write_data_i[IRQ_STI];
            seip_q  <= write_data_i[IRQ_SEI];
          end
          CSR_HIP: vssip_q <= write_data_i[IRQ_VSSI];
          CSR_HVIP: begin
            vssip_q <= write_data_i[IRQ_VSSI];
            vstip_q <= write_data_i[IRQ_VSTI];
            vseip_q <= write_data_i[IRQ_VSEI];
          end
          CSR_VSIP: begin
            if (hideleg_i[IRQ_VSSI]) begin
              vssip_q <= write_data_i[IRQ_SSI];
            end
          end
          default: ;
        endcase
      end
    end
  end

  // ==========================================================================
  // INTERRUPT SELECT
  // ==========================================================================
  // The selected interrupt is registered. Its one-cycle lag after a change of
  // mstatus, vsstatus, mie, the privilege or V cannot be seen: a serializer
  // holds off interrupts until its refetch, and the cycle after a trap or
  // return takes none.
  localparam logic [IRQ_W-1:0] VS_IRQ_MASK = 17'h0_0444;

  logic [IRQ_W-1:0] enabled;
  logic [IRQ_W-1:0] hs_delegated;
  logic [IRQ_W-1:0] m_ready;
  logic [IRQ_W-1:0] hs_ready;
  logic [IRQ_W-1:0] vs_ready;
  logic             m_enabled;
  logic             hs_enabled;
  logic             vs_enabled;
  logic             irq_valid;
  logic [4:0]       irq_code;
  trap_target_e     irq_target;
  logic             irq_valid_q;
  logic [4:0]       irq_code_q;
  logic             irq_wake_q;
  trap_target_e     exc_target;
  trap_target_e     irq_target_q;
  logic [31:0]      medeleg_bits;
  logic [31:0]      hedeleg_bits;
  vaddr_t           irq_pc;
  vaddr_t           irq_pc_q;
  /* verilator lint_off UNUSEDSIGNAL */
  xlen_t            exc_tvec;                  // bit 1 always reads zero
  xlen_t            irq_tvec;
  /* verilator lint_on UNUSEDSIGNAL */

  // The VS bits of mideleg are fixed at one, so they never trap to M
  assign hs_delegated = sup_delegated | VS_IRQ_MASK;
  assign enabled      = mip & irq_enable_i;

  // With V=1 every interrupt to HS is enabled, whatever the VS enables
  assign m_enabled  = (priv_i != PRIV_M) || mie_i;
  assign hs_enabled = virt_i || (priv_i == PRIV_U) || (priv_i == PRIV_S && sie_i);
  assign vs_enabled = virt_i && ((priv_i == PRIV_U) || vs_sie_i);
  assign m_ready    = enabled & ~hs_delegated & {IRQ_W{m_enabled}};
  assign hs_ready   = enabled & hs_delegated & ~hideleg_i & {IRQ_W{hs_enabled}};
  assign vs_ready   = enabled & hideleg_i & {IRQ_W{vs_enabled}};

  // Interrupts to M go before those to HS, and those before VS. The bus
  // error interrupt follows the standard machine interrupts. A VS interrupt
  // taken in VS is reported with its supervisor code.
  always_comb begin
    irq_valid  = 1'b1;
    irq_target = TRAP_M;
    if (m_ready[IRQ_MEI]) irq_code = 5'(IRQ_MEI);
    else if (m_ready[IRQ_MSI]) irq_code = 5'(IRQ_MSI);
    else if (m_ready[IRQ_MTI]) irq_code = 5'(IRQ_MTI);
    else if (m_ready[IRQ_BUS_ERR]) irq_code = 5'(IRQ_BUS_ERR);
    else if (m_ready[IRQ_SEI]) irq_code = 5'(IRQ_SEI);
    else if (m_ready[IRQ_SSI]) irq_code = 5'(IRQ_SSI);
    else if (m_ready[IRQ_STI]) irq_code = 5'(IRQ_STI);
    else begin
      irq_target = TRAP_HS;
      if (hs_ready[IRQ_SEI]) irq_code = 5'(IRQ_SEI);
      else if (hs_ready[IRQ_SSI]) irq_code = 5'(IRQ_SSI);
      else if (hs_ready[IRQ_STI]) irq_code = 5'(IRQ_STI);
      else if (hs_ready[IRQ_VSEI]) irq_code = 5'(IRQ_VSEI);
      else if (hs_ready[IRQ_VSSI]) irq_code = 5'(IRQ_VSSI);
      else if (hs_ready[IRQ_VSTI]) irq_code = 5'(IRQ_VSTI);
      else begin
        irq_target = TRAP_VS;
        if (vs_ready[IRQ_VSEI]) irq_code = 5'(IRQ_SEI);
        else if (vs_ready[IRQ_VSSI]) irq_code = 5'(IRQ_SSI);
        else if (vs_ready[IRQ_VSTI]) irq_code = 5'(IRQ_STI);
        else begin
          irq_valid  = 1'b0;
          irq_target = TRAP_M;
          irq_code   = '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_valid_q  <= 1'b0;
      irq_code_q   <= '0;
      irq_target_q <= TRAP_M;
      irq_pc_q     <= '0;
      irq_wake_q   <= 1'b0;
    end else begin
      irq_valid_q  <= irq_valid;
      irq_code_q   <= irq_code;
      irq_target_q <= irq_target;
      irq_pc_q     <= irq_pc;
      irq_wake_q   <= (enabled != '0);
    end
  end

  // ==========================================================================
  // TRAP TARGET
  // ==========================================================================
  // The exception target is formed from registers alone, and the interrupt
  // target is registered, so the decision to trap only selects between them.
  assign medeleg_bits = 32'(medeleg_i);
  assign hedeleg_bits = 32'(hedeleg_i);

  always_comb begin
    exc_target = TRAP_M;
    if (priv_i != PRIV_M && medeleg_bits[exc_code_i]) begin
      exc_target = (virt_i && hedeleg_bits[exc_code_i]) ? TRAP_VS : TRAP_HS;
    end
  end

  assign target_o = trap_irq_i ? irq_target_q : exc_target;
  assign exc_pc_o = {exc_tvec[63:2], 2'b00};
  assign irq_pc_o = irq_pc_q;

  always_comb begin
    case (exc_target)
      TRAP_VS: exc_tvec = vstvec_i;
      TRAP_HS: exc_tvec = stvec_i;
      default: exc_tvec = mtvec_i;
    endcase
    case (irq_target)
      TRAP_VS: irq_tvec = vstvec_i;
      TRAP_HS: irq_tvec = stvec_i;
      default: irq_tvec = mtvec_i;
    endcase
  end

  always_comb begin
    irq_pc = {irq_tvec[63:2], 2'b00};
    if (irq_tvec[0]) begin
      irq_pc = {irq_tvec[63:2], 2'b00} + {57'b0, irq_code, 2'b00};
    end
  end

  // ==========================================================================
  // OUTPUTS
  // ==========================================================================
  assign irq_pending_o = irq_pending;
  assign irq_written_o = {1'b0, vseip_q, seip_q, 2'b0, vstip_q, stip_q, 2'b0, vssip_q, ssip_q, 1'b0};
  assign mip_o         = mip;
  assign bus_err_o     = bus_err_q;
  assign irq_valid_o   = irq_valid_q;
  assign irq_code_o    = irq_code_q;
  assign irq_wake_o    = irq_wake_q;

endmodule

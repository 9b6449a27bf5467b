// CSR file cut free for the completion table proofs: every output is a free input of the harness.
module enc_gct_csr
  import enc_pkg::*;
  import enc_gct_pkg::*;
(
  /* verilator lint_off UNUSEDSIGNAL */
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
  input  logic [11:0]         csr_addr_i,
  input  logic                csr_alias_i,
  input  sys_req_t            sys_i,
  output sys_resp_t           sys_o,
  output logic                sys_write_o,
  output logic                gstage_fence_o,
  output csr_bus_t            mmu_csr_o,
  input  xlen_t               mmu_rdata_i,
  input  logic                trap_i,
  input  logic                trap_irq_i,
  input  logic [4:0]          trap_code_i,
  input  vaddr_t              trap_epc_i,
  input  xlen_t               trap_tval_i,
  input  hyp_trap_t           trap_htrap_i,
  input  logic [4:0]          exc_code_i,
  output trap_target_e        trap_target_o,
  output vaddr_t              exc_pc_o,
  output vaddr_t              irq_pc_o,
  input  logic                mret_i,
  input  logic                sret_i,
  output vaddr_t              mepc_o,
  output vaddr_t              sepc_o,
  input  logic [SLOT_W-1:0]   retire_count_i,
  input  logic [4:0]          fflags_i,
  input  logic                fp_dirty_i,
  output logic                irq_valid_o,
  output logic [4:0]          irq_code_o,
  output logic                irq_wake_o,
  output csr_state_t          csr_o
  /* verilator lint_on UNUSEDSIGNAL */
);

  assign sys_o       = enc_gct_formal.csr_sys_i;
  assign sys_write_o = enc_gct_formal.csr_write_i;
  assign gstage_fence_o = enc_gct_formal.csr_gstage_fence_i;
  assign trap_target_o = enc_gct_formal.csr_trap_target_i;
  assign mmu_csr_o   = enc_gct_formal.csr_mmu_i;
  assign exc_pc_o    = enc_gct_formal.csr_exc_pc_i;
  assign irq_pc_o    = enc_gct_formal.csr_irq_pc_i;
  assign mepc_o      = enc_gct_formal.csr_mepc_i;
  assign sepc_o      = enc_gct_formal.csr_sepc_i;
  assign irq_valid_o = enc_gct_formal.csr_irq_valid_i;
  assign irq_code_o  = enc_gct_formal.csr_irq_code_i;
  assign irq_wake_o  = enc_gct_formal.csr_irq_wake_i;
  assign csr_o       = enc_gct_formal.csr_state_i;

endmodule

// PMP check cut free for the M39 proof: both walkers see the same free verdict.
module enc_mmu_pmp_check
  import enc_pkg::*;
  import enc_mmu_pkg::*;
#(
    parameter int unsigned GRANULES = 2
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  pmp_cfg_t [ NUM_PMP-1:0]                 cfg_i,
    input  logic     [ NUM_PMP-1:0][PMP_ADDR_W-1:0] addr_i,
    input  logic     [ NUM_PMP-1:0][PMP_ADDR_W-1:0] ignore_i,
    input  paddr_t                                  paddr_i,
    input  priv_e                                   priv_i,
    input  access_e                                 access_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     [GRANULES-1:0]                 allow_o,
    output logic                                    split_o
);

  assign allow_o = GRANULES'(enc_m39_miter.pmp_allow_i);
  assign split_o = enc_m39_miter.pmp_split_i;

endmodule

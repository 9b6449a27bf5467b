// Physical memory protection check of one access against the sixteen entries.
module enc_mmu_pmp_check
  import enc_pkg::*;
  import enc_mmu_pkg::*;
(
    input  pmp_cfg_t [NUM_PMP-1:0]                 cfg_i,
    input  logic     [NUM_PMP-1:0][PMP_ADDR_W-1:0] addr_i,
    // verilator lint_off UNUSEDSIGNAL
    // Bits 1:0 sit inside the four-byte granule
    input  paddr_t                                 paddr_i,
    // verilator lint_on UNUSEDSIGNAL
    input  priv_e                                  priv_i,
    input  access_e                                access_i,
    output logic                                   allow_o,
    output logic     [NUM_PMP-1:0]                 first_o     // lowest matching entry, one-hot
);

  logic [PMP_ADDR_W-1:0] word;
  logic [NUM_PMP-1:0]    match;

  assign word = PMP_ADDR_W'(paddr_i[PADDR_W-1:2]);

  // MATCH PER ENTRY
  always_comb begin
    for (int i = 0; i < NUM_PMP; i++) begin
      logic [PMP_ADDR_W-1:0] lower;
      logic [PMP_ADDR_W-2:0] trailing;
      logic [PMP_ADDR_W-1:0] ignore;
      lower = '0;
      if (i > 0) begin
        lower = addr_i[i-1];
      end
      // NAPOT ignores the trailing ones of pmpaddr and the bit above them
      trailing = addr_i[i][PMP_ADDR_W-2:0] & ~(addr_i[i][PMP_ADDR_W-2:0] + 1'b1);
      ignore   = {trailing, 1'b1};
      case (cfg_i[i].mode)
        PMP_TOR:   match[i] = (word >= lower) && (word < addr_i[i]);
        PMP_NA4:   match[i] = (word == addr_i[i]);
        PMP_NAPOT: match[i] = ((word ^ addr_i[i]) & ~ignore) == '0;
        default:   match[i] = 1'b0;
      endcase
    end
  end

  // LOWEST MATCHING ENTRY DECIDES
  always_comb begin
    allow_o = (priv_i == PRIV_M);
    first_o = '0;
    for (int i = NUM_PMP - 1; i >= 0; i--) begin
      if (match[i]) begin
        first_o    = '0;
        first_o[i] = 1'b1;
        if ((priv_i == PRIV_M) && !cfg_i[i].lock) begin
          allow_o = 1'b1;
        end else begin
          case (access_i)
            ACCESS_READ:  allow_o = cfg_i[i].r;
            ACCESS_WRITE: allow_o = cfg_i[i].w;
            default:      allow_o = cfg_i[i].x;
          endcase
        end
      end
    end
  end

endmodule

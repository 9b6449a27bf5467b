// Physical memory protection check of an aligned group of four-byte granules.
module enc_mmu_pmp_check
  import enc_pkg::*;
  import enc_mmu_pkg::*;
#(
  parameter int unsigned GRANULES = 2
) (
  input  pmp_cfg_t [ NUM_PMP-1:0]                 cfg_i,
  input  logic     [ NUM_PMP-1:0][PMP_ADDR_W-1:0] addr_i,
  input  logic     [ NUM_PMP-1:0][PMP_ADDR_W-1:0] ignore_i,  // NAPOT bits not compared
  // verilator lint_off UNUSEDSIGNAL
  // Bits 1:0 sit inside the four-byte granule
  input  paddr_t                                  paddr_i,
  // verilator lint_on UNUSEDSIGNAL
  input  priv_e                                   priv_i,
  input  access_e                                 access_i,
  output logic     [GRANULES-1:0]                 allow_o,
  output logic                                    split_o    // lowest matching entries differ
);

  // Granule g is the word {upper, low | g}, so the upper part is compared once
  localparam int unsigned LOW_W = (GRANULES > 2) ? $clog2(GRANULES) : 1;
  localparam int unsigned UPPER_W = PMP_ADDR_W - LOW_W;

  logic [UPPER_W-1:0] upper;
  logic [  LOW_W-1:0] low;

  assign upper = UPPER_W'(paddr_i[PADDR_W-1:2+LOW_W]);
  assign low   = paddr_i[2+:LOW_W];

  // ==========================================================================
  // UPPER COMPARE PER ENTRY
  // ==========================================================================
  logic [NUM_PMP-1:0] upper_below;
  logic [NUM_PMP-1:0] upper_equal;
  logic [NUM_PMP-1:0] upper_point;

  always_comb begin
    for (int i = 0; i < NUM_PMP; i++) begin
      logic [UPPER_W-1:0] entry_upper;
      logic [UPPER_W-1:0] entry_ignore;
      entry_upper    = addr_i[i][PMP_ADDR_W-1:LOW_W];
      entry_ignore   = ignore_i[i][PMP_ADDR_W-1:LOW_W];
      upper_below[i] = upper < entry_upper;
      upper_equal[i] = upper == entry_upper;
      upper_point[i] = &(~(upper ^ entry_upper) | entry_ignore);
    end
  end

  // ==========================================================================
  // MATCH PER GRANULE AND ENTRY
  // ==========================================================================
  logic [GRANULES-1:0][NUM_PMP-1:0] match;

  always_comb begin
    for (int g = 0; g < GRANULES; g++) begin
      logic [  LOW_W-1:0] granule_low;
      logic [NUM_PMP-1:0] below;
      logic [NUM_PMP-1:0] above_base;
      granule_low = low | LOW_W'(g);
      for (int i = 0; i < NUM_PMP; i++) begin
        below[i] = upper_below[i] || (upper_equal[i] && (granule_low < addr_i[i][LOW_W-1:0]));
      end
      // TOR takes entry i-1 as its base, and 0 below entry 0
      above_base = {~below[NUM_PMP-2:0], 1'b1};
      for (int i = 0; i < NUM_PMP; i++) begin
        logic point;
        point = upper_point[i]
                && (&(~(granule_low ^ addr_i[i][LOW_W-1:0]) | ignore_i[i][LOW_W-1:0]));
        case (cfg_i[i].mode)
          PMP_TOR:   match[g][i] = above_base[i] && below[i];
          PMP_NA4:   match[g][i] = point;
          PMP_NAPOT: match[g][i] = point;
          default:   match[g][i] = 1'b0;
        endcase
      end
    end
  end

  // ==========================================================================
  // LOWEST MATCHING ENTRY DECIDES
  // ==========================================================================
  logic [NUM_PMP-1:0] permit;

  function automatic logic [NUM_PMP-1:0] below_entry(int unsigned entry);
    return NUM_PMP'((1 << entry) - 1);
  endfunction

  always_comb begin
    for (int i = 0; i < NUM_PMP; i++) begin
      case (access_i)
        ACCESS_READ:  permit[i] = cfg_i[i].r;
        ACCESS_WRITE: permit[i] = cfg_i[i].w;
        default:      permit[i] = cfg_i[i].x;
      endcase
      if ((priv_i == PRIV_M) && !cfg_i[i].lock) begin
        permit[i] = 1'b1;
      end
    end
  end

  // The selects of the first match are exclusive, so each OR is a tree
  always_comb begin
    for (int g = 0; g < GRANULES; g++) begin
      logic [NUM_PMP-1:0] first;
      for (int i = 0; i < NUM_PMP; i++) begin
        first[i] = match[g][i] && !(|(match[g] & below_entry(i)));
      end
      allow_o[g] = |(first & permit) || ((priv_i == PRIV_M) && !(|match[g]));
    end
  end

  // At the lowest entry that any granule matches, all of them must match
  always_comb begin
    logic [NUM_PMP-1:0] any;
    logic [NUM_PMP-1:0] all;
    any = '0;
    all = '1;
    for (int g = 0; g < GRANULES; g++) begin
      any = any | match[g];
      all = all & match[g];
    end
    split_o = 1'b0;
    for (int i = 0; i < NUM_PMP; i++) begin
      split_o = split_o || (any[i] && !all[i] && !(|(any & below_entry(i))));
    end
  end

endmodule

// PTE cache of 16 non-leaf PTEs that let a walk skip the levels above them.
module enc_mmu_ptec
  import enc_pkg::*;
  import enc_mmu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // LOOKUP IN M1
  input  vpn_t        vpn_i,
  input  asid_t       asid_i,
  output logic        hit_o,
  output ptec_entry_t entry_o,

  // WRITES FROM THE WALKERS, LOWER WALKER FIRST
  input ptec_write_t [NUM_WALKERS-1:0] write_i,

  // EVERY FENCE EMPTIES THE CACHE
  input logic clear_i
);

  ptec_entry_t [ PTEC_SIZE-1:0] entry_q;
  logic        [PTEC_IDX_W-1:0] victim_q;

  // verilator lint_off UNUSEDSIGNAL
  // Each level compares its own prefix
  function automatic logic prefix_match(logic [LEVEL_W-1:0] level, vpn_t a, vpn_t b);
    case (level)
      2'd1:    return a[VPN_W-1:VPN_PART_W] == b[VPN_W-1:VPN_PART_W];
      2'd2:    return a[VPN_W-1:2*VPN_PART_W] == b[VPN_W-1:2*VPN_PART_W];
      default: return a[VPN_W-1:3*VPN_PART_W] == b[VPN_W-1:3*VPN_PART_W];
    endcase
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // LOOKUP
  // ==========================================================================
  // The deepest table wins, then the lowest entry
  logic [PTEC_SIZE-1:0] match;

  always_comb begin
    for (int i = 0; i < PTEC_SIZE; i++) begin
      match[i] = entry_q[i].valid && prefix_match(entry_q[i].level, entry_q[i].vpn, vpn_i) &&
          (entry_q[i].g || (entry_q[i].asid == asid_i));
    end
  end

  always_comb begin
    hit_o   = 1'b0;
    entry_o = '0;
    for (int level = 3; level >= 1; level--) begin
      for (int i = PTEC_SIZE - 1; i >= 0; i--) begin
        if (match[i] && (entry_q[i].level == LEVEL_W'(level))) begin
          hit_o   = 1'b1;
          entry_o = entry_q[i];
        end
      end
    end
  end

  // ==========================================================================
  // WRITE
  // ==========================================================================
  ptec_write_t                  write;
  logic        [PTEC_IDX_W-1:0] write_idx;
  logic                         all_valid;

  always_comb begin
    write = write_i[NUM_WALKERS-1];
    for (int w = NUM_WALKERS - 1; w >= 0; w--) begin
      if (write_i[w].valid) begin
        write = write_i[w];
      end
    end
  end

  always_comb begin
    write_idx = victim_q;
    all_valid = 1'b1;
    for (int i = PTEC_SIZE - 1; i >= 0; i--) begin
      if (!entry_q[i].valid) begin
        write_idx = PTEC_IDX_W'(i);
        all_valid = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q  <= '0;
      victim_q <= '0;
    end else if (clear_i) begin
      for (int i = 0; i < PTEC_SIZE; i++) begin
        entry_q[i].valid <= 1'b0;
      end
    end else if (write.valid) begin
      entry_q[write_idx] <= '{
          valid: 1'b1,
          g: write.g,
          level: write.level,
          vpn: write.vpn,
          asid: write.asid,
          ppn: write.ppn
      };
      if (all_valid) begin
        victim_q <= victim_q + 1'b1;
      end
    end
  end

endmodule

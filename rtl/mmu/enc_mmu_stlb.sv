// Superpage DTLB of 16 fully associative 2 MiB and 1 GiB entries in flops.
module enc_mmu_stlb
  import enc_pkg::*;
  import enc_mmu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // LOOKUP IN A1
  input  vpn_t  [NUM_LS_PIPES-1:0] a1_vpn_i,
  input  asid_t                    a1_asid_i,
  output logic  [NUM_LS_PIPES-1:0] a1_hit_o,
  output ppn_t  [NUM_LS_PIPES-1:0] a1_ppn_o,
  output perm_t [NUM_LS_PIPES-1:0] a1_perm_o,

  // FILL
  input logic  fill_valid_i,
  input leaf_t fill_leaf_i,

  // FENCE
  input fence_op_t fence_i
);

  stlb_entry_t [ STLB_SIZE-1:0] entry_q;
  logic        [STLB_IDX_W-1:0] victim_q;

  // ==========================================================================
  // LOOKUP
  // ==========================================================================
  // verilator lint_off UNUSEDSIGNAL
  // Each page size compares its own prefix
  function automatic logic page_match(stlb_entry_t e, vpn_t vpn);
    if (e.giga) begin
      return e.vpn[VPN_W-1:2*VPN_PART_W] == vpn[VPN_W-1:2*VPN_PART_W];
    end
    return e.vpn[VPN_W-1:VPN_PART_W] == vpn[VPN_W-1:VPN_PART_W];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      a1_hit_o[p]  = 1'b0;
      a1_ppn_o[p]  = '0;
      a1_perm_o[p] = '0;
      // Lowest entry first
      for (int i = STLB_SIZE - 1; i >= 0; i--) begin
        if (entry_q[i].valid && page_match(
                entry_q[i], a1_vpn_i[p]
            ) && (entry_q[i].g || (entry_q[i].asid == a1_asid_i))) begin
          a1_hit_o[p]  = 1'b1;
          a1_perm_o[p] = entry_q[i].perm;
          if (entry_q[i].giga) begin
            a1_ppn_o[p] = {entry_q[i].ppn[PPN_W-1:2*VPN_PART_W], a1_vpn_i[p][2*VPN_PART_W-1:0]};
          end else begin
            a1_ppn_o[p] = {entry_q[i].ppn[PPN_W-1:VPN_PART_W], a1_vpn_i[p][VPN_PART_W-1:0]};
          end
        end
      end
    end
  end

  // ==========================================================================
  // FENCE
  // ==========================================================================
  // A piece of a 512 GiB page is named by VA bits 47:39 alone
  logic [STLB_SIZE-1:0] fence_clear;

  always_comb begin
    for (int i = 0; i < STLB_SIZE; i++) begin
      logic page;
      logic space;
      if (entry_q[i].piece) begin
        page = entry_q[i].vpn[VPN_W-1:3*VPN_PART_W] == fence_i.vpn[VPN_W-1:3*VPN_PART_W];
      end else begin
        page = page_match(entry_q[i], fence_i.vpn);
      end
      page           = page || !fence_i.has_addr;
      space          = !fence_i.has_asid || ((entry_q[i].asid == fence_i.asid) && !entry_q[i].g);
      fence_clear[i] = fence_i.start && page && space;
    end
  end

  // ==========================================================================
  // FILL
  // ==========================================================================
  logic        [STLB_IDX_W-1:0] fill_idx;
  logic                         all_valid;
  stlb_entry_t                  fill_entry;

  always_comb begin
    fill_idx  = victim_q;
    all_valid = 1'b1;
    for (int i = STLB_SIZE - 1; i >= 0; i--) begin
      if (!entry_q[i].valid) begin
        fill_idx  = STLB_IDX_W'(i);
        all_valid = 1'b0;
      end
    end
  end

  always_comb begin
    fill_entry       = '0;
    fill_entry.valid = 1'b1;
    fill_entry.g     = fill_leaf_i.g;
    fill_entry.piece = (fill_leaf_i.size == PAGE_512G);
    fill_entry.giga  = (fill_leaf_i.size != PAGE_2M);
    fill_entry.vpn   = fill_leaf_i.vpn;
    fill_entry.asid  = fill_leaf_i.asid;
    fill_entry.ppn   = fill_leaf_i.ppn;
    fill_entry.perm  = fill_leaf_i.perm;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q  <= '0;
      victim_q <= '0;
    end else begin
      for (int i = 0; i < STLB_SIZE; i++) begin
        if (fence_clear[i]) begin
          entry_q[i].valid <= 1'b0;
        end
      end
      if (fill_valid_i) begin
        entry_q[fill_idx] <= fill_entry;
        if (all_valid) begin
          victim_q <= victim_q + 1'b1;
        end
      end
    end
  end

endmodule

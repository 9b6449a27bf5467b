// Superpage DTLB of 16 fully associative 2 MiB and 1 GiB entries in flops.
module enc_mmu_stlb
  import enc_pkg::*;
  import enc_mmu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // LOOKUP IN A1
  input  vpn_t   [NUM_LS_PIPES-1:0] a1_vpn_i,
  input  tctx_t  [NUM_LS_PIPES-1:0] a1_ctx_i,
  output logic   [NUM_LS_PIPES-1:0] a1_hit_o,
  output ppn_t   [NUM_LS_PIPES-1:0] a1_ppn_o,
  output perm_t  [NUM_LS_PIPES-1:0] a1_perm_o,
  output gperm_t [NUM_LS_PIPES-1:0] a1_gperm_o,
  input  logic   [NUM_LS_PIPES-1:0] a1_drop_i,   // hit entry refused by its G stage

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

  logic [NUM_LS_PIPES-1:0][STLB_SIZE-1:0] a1_hit_entry;

  always_comb begin
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      logic guest;
      guest           = (a1_ctx_i[p].kind == KIND_GUEST);
      a1_hit_o[p]     = 1'b0;
      a1_ppn_o[p]     = '0;
      a1_perm_o[p]    = '0;
      a1_gperm_o[p]   = '0;
      a1_hit_entry[p] = '0;
      // Lowest entry first
      for (int i = STLB_SIZE - 1; i >= 0; i--) begin
        if (entry_q[i].valid && (entry_q[i].guest == guest)
            && (entry_q[i].vmid == a1_ctx_i[p].vmid) && page_match(
                entry_q[i], a1_vpn_i[p]
            ) && (entry_q[i].g || (entry_q[i].asid == a1_ctx_i[p].asid))) begin
          a1_hit_o[p]     = 1'b1;
          a1_perm_o[p]    = entry_q[i].perm;
          a1_gperm_o[p]   = entry_q[i].gperm;
          a1_hit_entry[p] = STLB_SIZE'(1) << i;
          if (entry_q[i].giga) begin
            a1_ppn_o[p] = {entry_q[i].ppn[PPN_W-1:2*VPN_PART_W], a1_vpn_i[p][2*VPN_PART_W-1:0]};
          end else begin
            a1_ppn_o[p] = {entry_q[i].ppn[PPN_W-1:VPN_PART_W], a1_vpn_i[p][VPN_PART_W-1:0]};
          end
        end
      end
    end
  end

  // A refused entry goes a cycle later, as in the DTLB
  logic [STLB_SIZE-1:0] drop;
  logic [STLB_SIZE-1:0] drop_q;

  always_comb begin
    drop = '0;
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      if (a1_drop_i[p]) begin
        drop = drop | a1_hit_entry[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= '0;
    end else begin
      drop_q <= drop;
    end
  end

  // ==========================================================================
  // FENCE
  // ==========================================================================
  // The fence's page is matched at the entry's own size. A piece entry goes
  // with every fence of its kind that has an address.
  logic [STLB_SIZE-1:0] fence_clear;

  always_comb begin
    for (int i = 0; i < STLB_SIZE; i++) begin
      vpn_t named;
      named = page_match(entry_q[i], fence_i.vpn) ? fence_i.vpn : entry_q[i].vpn;
      fence_clear[i] = fence_i.start && fence_hits(
          fence_i,
          entry_q[i].guest ? KIND_GUEST : KIND_HOST,
          named,
          entry_q[i].vmid,
          entry_q[i].asid,
          entry_q[i].g,
          entry_q[i].piece
      );
    end
  end

  // ==========================================================================
  // FILL
  // ==========================================================================
  logic        [STLB_IDX_W-1:0] fill_idx;
  logic                         all_valid;
  logic                         fill_guest;
  stlb_entry_t                  fill_entry;

  assign fill_guest = (fill_leaf_i.kind == KIND_GUEST);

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

  // A 512 GiB leaf is held as the 1 GiB piece touched
  always_comb begin
    fill_entry       = '0;
    fill_entry.valid = 1'b1;
    fill_entry.g     = fill_leaf_i.g;
    fill_entry.guest = fill_guest;
    fill_entry.piece = fill_leaf_i.piece || (fill_leaf_i.size == PAGE_512G);
    fill_entry.giga  = (fill_leaf_i.size != PAGE_2M);
    fill_entry.vpn   = fill_leaf_i.vpn;
    fill_entry.vmid  = fill_guest ? fill_leaf_i.vmid : '0;
    fill_entry.asid  = fill_leaf_i.asid;
    fill_entry.ppn   = fill_leaf_i.ppn;
    fill_entry.perm  = fill_leaf_i.perm;
    fill_entry.gperm = fill_guest ? fill_leaf_i.gperm : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q  <= '0;
      victim_q <= '0;
    end else begin
      if (fill_valid_i) begin
        entry_q[fill_idx] <= fill_entry;
        if (all_valid) begin
          victim_q <= victim_q + 1'b1;
        end
      end
      for (int i = 0; i < STLB_SIZE; i++) begin
        if (fence_clear[i] || drop_q[i]) begin
          entry_q[i].valid <= 1'b0;
        end
      end
    end
  end

endmodule

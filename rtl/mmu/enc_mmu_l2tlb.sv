// Shared L2 TLB of 512 4 KiB host, guest and G-stage entries in 128 sets of 4 ways.
module enc_mmu_l2tlb
  import enc_pkg::*;
  import enc_mmu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // LOOKUP, SET READ IN M0 AND COMPARE IN M1
  input  logic                 m0_valid_i,
  input  logic  [L2_SET_W-1:0] m0_set_i,
  input  vpn_t                 m1_vpn_i,
  input  tctx_t                m1_ctx_i,
  output logic                 m1_hit_o,
  output leaf_t                m1_leaf_o,

  // FILL
  input logic  fill_valid_i,
  // verilator lint_off UNUSEDSIGNAL
  // Every fill here is a 4 KiB page or piece
  input leaf_t fill_leaf_i,
  // verilator lint_on UNUSEDSIGNAL

  // FENCE
  input fence_op_t                fence_i,
  input logic                     sweep_read_i,
  input logic      [L2_SET_W-1:0] sweep_set_i
);

  // Kind, valid, global and piece bits are flops, the rest is in the array
  typedef struct packed {
    logic [L2_TAG_W-1:0] tag;
    vmid_t               vmid;
    asid_t               asid;
    ppn_t                ppn;
    perm_t               perm;
    gperm_t              gperm;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  typedef logic [L2_WAYS-1:0] way_vec_t;

  // ==========================================================================
  // FLOP BITS AND REPLACEMENT
  // ==========================================================================
  way_vec_t [ L2_SETS-1:0]               valid_q;
  way_vec_t [ L2_SETS-1:0]               global_q;
  way_vec_t [ L2_SETS-1:0]               piece_q;
  tkind_e   [ L2_SETS-1:0][ L2_WAYS-1:0] kind_q;
  logic     [ L2_SETS-1:0][L2_WAY_W-1:0] victim_q;

  logic     [L2_SET_W-1:0]               fill_set;
  logic     [L2_WAY_W-1:0]               fill_way;
  entry_t                                fill_entry;

  vpn_t fill_vpn;
  // verilator lint_off UNUSEDSIGNAL
  // The set bits chose the row in M0
  vpn_t m1_vpn;
  // verilator lint_on UNUSEDSIGNAL

  assign fill_vpn = compare_vpn(fill_leaf_i.kind, fill_leaf_i.vpn);
  assign m1_vpn   = compare_vpn(m1_ctx_i.kind, m1_vpn_i);
  assign fill_set = fill_vpn[L2_SET_W-1:0];

  // First invalid way, else the set's round-robin counter
  always_comb begin
    fill_way = victim_q[fill_set];
    for (int w = L2_WAYS - 1; w >= 0; w--) begin
      if (!valid_q[fill_set][w]) begin
        fill_way = L2_WAY_W'(w);
      end
    end
  end

  always_comb begin
    fill_entry       = '0;
    fill_entry.tag   = fill_vpn[VPN_W-1:L2_SET_W];
    fill_entry.vmid  = (fill_leaf_i.kind == KIND_HOST) ? vmid_t'(0) : fill_leaf_i.vmid;
    fill_entry.asid  = (fill_leaf_i.kind == KIND_GSTAGE) ? asid_t'(0) : fill_leaf_i.asid;
    fill_entry.ppn   = fill_leaf_i.ppn;
    fill_entry.perm  = fill_leaf_i.perm;
    fill_entry.gperm = fill_leaf_i.gperm;
  end

  // ==========================================================================
  // ARRAY
  // ==========================================================================
  logic                  re;
  logic   [L2_SET_W-1:0] read_set;
  entry_t [ L2_WAYS-1:0] row;

  assign re       = m0_valid_i || sweep_read_i;
  assign read_set = sweep_read_i ? sweep_set_i : m0_set_i;

  for (genvar w = 0; w < L2_WAYS; w++) begin : g_way
    logic [ENTRY_W-1:0] way_rdata;

    enc_ram_1r1w #(
      .DEPTH(L2_SETS),
      .WIDTH(ENTRY_W)
    ) u_array (
      .clk_i  (clk_i),
      .re_i   (re),
      .raddr_i(read_set),
      .rdata_o(way_rdata),
      .we_i   (fill_valid_i && (fill_way == L2_WAY_W'(w))),
      .waddr_i(fill_set),
      .wdata_i(fill_entry)
    );

    assign row[w] = way_rdata;
  end

  // Flop bits are sampled with the read
  way_vec_t                m1_valid_q;
  way_vec_t                m1_global_q;
  way_vec_t                m1_piece_q;
  tkind_e   [L2_WAYS-1:0] m1_kind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_valid_q  <= '0;
      m1_global_q <= '0;
      m1_piece_q  <= '0;
      m1_kind_q   <= '0;
    end else if (re) begin
      m1_valid_q  <= valid_q[read_set];
      m1_global_q <= global_q[read_set];
      m1_piece_q  <= piece_q[read_set];
      m1_kind_q   <= kind_q[read_set];
    end
  end

  // ==========================================================================
  // LOOKUP
  // ==========================================================================
  // The kind is compared first, so a guest virtual lookup never meets a
  // G-stage entry and a host lookup never meets a guest one.
  way_vec_t way_hit;

  always_comb begin
    for (int w = 0; w < L2_WAYS; w++) begin
      way_hit[w] = m1_valid_q[w] && (m1_kind_q[w] == m1_ctx_i.kind)
                   && (row[w].tag == m1_vpn[VPN_W-1:L2_SET_W])
                   && ((m1_ctx_i.kind == KIND_HOST) || (row[w].vmid == m1_ctx_i.vmid))
                   && ((m1_ctx_i.kind == KIND_GSTAGE) || m1_global_q[w]
                       || (row[w].asid == m1_ctx_i.asid));
    end
  end

  always_comb begin
    m1_hit_o  = 1'b0;
    m1_leaf_o = '0;
    for (int w = L2_WAYS - 1; w >= 0; w--) begin
      if (way_hit[w]) begin
        m1_hit_o        = 1'b1;
        m1_leaf_o.ppn   = row[w].ppn;
        m1_leaf_o.perm  = row[w].perm;
        m1_leaf_o.gperm = row[w].gperm;
        m1_leaf_o.g     = m1_global_q[w];
        m1_leaf_o.piece = m1_piece_q[w];
      end
    end
    m1_leaf_o.vpn  = m1_vpn_i;
    m1_leaf_o.kind = m1_ctx_i.kind;
    m1_leaf_o.vmid = m1_ctx_i.vmid;
    m1_leaf_o.asid = m1_ctx_i.asid;
    m1_leaf_o.size = PAGE_4K;
  end

  // ==========================================================================
  // FENCE
  // ==========================================================================
  logic                    sweep_cmp_q;
  logic     [L2_SET_W-1:0] sweep_set_q;
  way_vec_t                sweep_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_cmp_q <= 1'b0;
      sweep_set_q <= '0;
    end else begin
      sweep_cmp_q <= sweep_read_i;
      if (sweep_read_i) begin
        sweep_set_q <= sweep_set_i;
      end
    end
  end

  fence_op_t sweep_fence;

  always_comb begin
    sweep_fence     = fence_i;
    sweep_fence.vpn = compare_vpn((fence_i.kind == SFENCE_HOST) ? KIND_HOST : KIND_GUEST,
                                  fence_i.vpn);
  end

  always_comb begin
    for (int w = 0; w < L2_WAYS; w++) begin
      sweep_clear[w] = sweep_cmp_q && fence_hits(
        sweep_fence,
        m1_kind_q[w],
        {row[w].tag, sweep_set_q},
        row[w].vmid,
        row[w].asid,
        m1_global_q[w],
        m1_piece_q[w]
      );
    end
  end

  // Clears in the fence's first cycle. The VMID is not in flops, so a full
  // guest fence takes the guest entries of every VMID, and a G-stage fence
  // the guest and G-stage entries of every VMID. Piece entries of the
  // fence's kind go with any fence that has an address.
  logic clear_host;
  logic clear_guest;
  logic clear_gstage;
  logic clear_piece;

  always_comb begin
    clear_host   = 1'b0;
    clear_guest  = 1'b0;
    clear_gstage = 1'b0;
    clear_piece  = 1'b0;
    if (fence_i.start) begin
      unique case (fence_i.kind)
        SFENCE_HOST: begin
          clear_host  = !fence_i.has_addr && !fence_i.has_asid;
          clear_piece = fence_i.has_addr;
        end
        SFENCE_GUEST: begin
          clear_guest = !fence_i.has_addr && !fence_i.has_asid;
          clear_piece = fence_i.has_addr;
        end
        default: begin
          clear_guest  = 1'b1;
          clear_gstage = 1'b1;
        end
      endcase
    end
  end

  function automatic logic start_clears(tkind_e kind, logic piece, logic host, logic guest,
                                        logic gstage, logic pieces, sfence_kind_e fence_kind);
    logic own_kind;
    own_kind = (fence_kind == SFENCE_HOST) ? (kind == KIND_HOST) : (kind == KIND_GUEST);
    return ((kind == KIND_HOST) && host) || ((kind == KIND_GUEST) && guest)
        || ((kind == KIND_GSTAGE) && gstage) || (pieces && piece && own_kind);
  endfunction

  // ==========================================================================
  // STATE UPDATE
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      global_q <= '0;
      piece_q  <= '0;
      kind_q   <= '0;
      victim_q <= '0;
    end else begin
      if (fill_valid_i) begin
        valid_q[fill_set][fill_way]  <= 1'b1;
        global_q[fill_set][fill_way] <= fill_leaf_i.g && (fill_leaf_i.kind != KIND_GSTAGE);
        piece_q[fill_set][fill_way]  <= fill_leaf_i.piece;
        kind_q[fill_set][fill_way]   <= fill_leaf_i.kind;
        if (valid_q[fill_set] == '1) begin
          victim_q[fill_set] <= victim_q[fill_set] + 1'b1;
        end
      end
      for (int w = 0; w < L2_WAYS; w++) begin
        if (sweep_clear[w]) begin
          valid_q[sweep_set_q][w] <= 1'b0;
        end
      end
      if (fence_i.start) begin
        for (int s = 0; s < L2_SETS; s++) begin
          for (int w = 0; w < L2_WAYS; w++) begin
            if (start_clears(
                    kind_q[s][w],
                    piece_q[s][w],
                    clear_host,
                    clear_guest,
                    clear_gstage,
                    clear_piece,
                    fence_i.kind
                )) begin
              valid_q[s][w] <= 1'b0;
            end
          end
        end
      end
    end
  end

endmodule

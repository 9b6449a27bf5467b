// Shared L2 TLB of 512 4 KiB entries in 128 sets of 4 ways.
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
  input  asid_t                m1_asid_i,
  output logic                 m1_hit_o,
  output leaf_t                m1_leaf_o,

  // FILL
  input logic  fill_valid_i,
  // verilator lint_off UNUSEDSIGNAL
  // Every fill here is a 4 KiB page
  input leaf_t fill_leaf_i,
  // verilator lint_on UNUSEDSIGNAL

  // FENCE
  input fence_op_t                fence_i,
  input logic                     sweep_read_i,
  input logic      [L2_SET_W-1:0] sweep_set_i
);

  localparam int unsigned ENTRY_W = $bits(l2_entry_t);

  typedef logic [L2_WAYS-1:0] way_vec_t;

  // ==========================================================================
  // VALID, GLOBAL AND REPLACEMENT BITS
  // ==========================================================================
  way_vec_t  [ L2_SETS-1:0]               valid_q;
  way_vec_t  [ L2_SETS-1:0]               global_q;
  logic      [ L2_SETS-1:0][L2_WAY_W-1:0] victim_q;

  logic      [L2_SET_W-1:0]               fill_set;
  logic      [L2_WAY_W-1:0]               fill_way;
  l2_entry_t                              fill_entry;

  assign fill_set = fill_leaf_i.vpn[L2_SET_W-1:0];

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
    fill_entry      = '0;
    fill_entry.tag  = fill_leaf_i.vpn[VPN_W-1:L2_SET_W];
    fill_entry.asid = fill_leaf_i.asid;
    fill_entry.ppn  = fill_leaf_i.ppn;
    fill_entry.perm = fill_leaf_i.perm;
  end

  // ==========================================================================
  // ARRAY
  // ==========================================================================
  logic                     re;
  logic      [L2_SET_W-1:0] read_set;
  l2_entry_t [ L2_WAYS-1:0] row;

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

  // Valid and global bits are sampled with the read
  way_vec_t m1_valid_q;
  way_vec_t m1_global_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_valid_q  <= '0;
      m1_global_q <= '0;
    end else if (re) begin
      m1_valid_q  <= valid_q[read_set];
      m1_global_q <= global_q[read_set];
    end
  end

  // ==========================================================================
  // LOOKUP
  // ==========================================================================
  always_comb begin
    m1_hit_o  = 1'b0;
    m1_leaf_o = '0;
    for (int w = L2_WAYS - 1; w >= 0; w--) begin
      if (m1_valid_q[w] && (row[w].tag == m1_vpn_i[VPN_W-1:L2_SET_W])
          && (m1_global_q[w] || (row[w].asid == m1_asid_i))) begin
        m1_hit_o       = 1'b1;
        m1_leaf_o.ppn  = row[w].ppn;
        m1_leaf_o.perm = row[w].perm;
        m1_leaf_o.g    = m1_global_q[w];
      end
    end
    m1_leaf_o.vpn  = m1_vpn_i;
    m1_leaf_o.asid = m1_asid_i;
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

  always_comb begin
    for (int w = 0; w < L2_WAYS; w++) begin
      sweep_clear[w] = sweep_cmp_q &&
          fence_hits(fence_i, KIND_HOST, {row[w].tag, sweep_set_q}, vmid_t'(0), row[w].asid,
                     m1_global_q[w], 1'b0);
    end
  end

  // ==========================================================================
  // STATE UPDATE
  // ==========================================================================
  logic full_clear;

  assign full_clear = fence_i.start && !fence_i.has_addr && !fence_i.has_asid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      global_q <= '0;
      victim_q <= '0;
    end else if (full_clear) begin
      valid_q <= '0;
    end else begin
      if (fill_valid_i) begin
        valid_q[fill_set][fill_way]  <= 1'b1;
        global_q[fill_set][fill_way] <= fill_leaf_i.g;
        if (valid_q[fill_set] == '1) begin
          victim_q[fill_set] <= victim_q[fill_set] + 1'b1;
        end
      end
      for (int w = 0; w < L2_WAYS; w++) begin
        if (sweep_clear[w]) begin
          valid_q[sweep_set_q][w] <= 1'b0;
        end
      end
    end
  end

endmodule

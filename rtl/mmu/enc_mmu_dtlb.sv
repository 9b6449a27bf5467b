// 4 KiB DTLB with one array copy per load pipe and shared valid and global bits.
module enc_mmu_dtlb
  import enc_pkg::*;
  import enc_mmu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // LOOKUP, SET READ IN A0 AND COMPARE IN A1
  input  logic  [NUM_LS_PIPES-1:0]                 a0_valid_i,
  input  logic  [NUM_LS_PIPES-1:0][DTLB_SET_W-1:0] a0_set_i,
  input  vpn_t  [NUM_LS_PIPES-1:0]                 a1_vpn_i,
  input  asid_t                                    a1_asid_i,
  output logic  [NUM_LS_PIPES-1:0]                 a1_hit_o,
  output ppn_t  [NUM_LS_PIPES-1:0]                 a1_ppn_o,
  output perm_t [NUM_LS_PIPES-1:0]                 a1_perm_o,

  // FILL
  input logic  fill_valid_i,
  // verilator lint_off UNUSEDSIGNAL
  // Every fill here is a 4 KiB page
  input leaf_t fill_leaf_i,
  // verilator lint_on UNUSEDSIGNAL

  // FENCE AND ITS SET READS THROUGH COPY 0
  input fence_op_t                  fence_i,
  input logic                       sweep_read_i,
  input logic      [DTLB_SET_W-1:0] sweep_set_i
);

  localparam int unsigned ENTRY_W = $bits(dtlb_entry_t);
  // The smallest register-file macro has 64 rows, so the 32 sets use its
  // lower half.
  localparam int unsigned RAM_DEPTH = 64;
  localparam int unsigned RAM_ADDR_W = 6;

  typedef logic [DTLB_WAYS-1:0] way_vec_t;

  // ==========================================================================
  // VALID, GLOBAL AND REPLACEMENT BITS
  // ==========================================================================
  way_vec_t    [ DTLB_SETS-1:0] valid_q;
  way_vec_t    [ DTLB_SETS-1:0] global_q;
  logic        [ DTLB_SETS-1:0] victim_q;

  // First invalid way, else the set's round-robin bit
  logic        [DTLB_SET_W-1:0] fill_set;
  logic                         fill_way;
  dtlb_entry_t                  fill_entry;

  assign fill_set = fill_leaf_i.vpn[DTLB_SET_W-1:0];

  always_comb begin
    if (!valid_q[fill_set][0]) begin
      fill_way = 1'b0;
    end else if (!valid_q[fill_set][1]) begin
      fill_way = 1'b1;
    end else begin
      fill_way = victim_q[fill_set];
    end
  end

  always_comb begin
    fill_entry      = '0;
    fill_entry.tag  = fill_leaf_i.vpn[VPN_W-1:DTLB_SET_W];
    fill_entry.asid = fill_leaf_i.asid;
    fill_entry.ppn  = fill_leaf_i.ppn;
    fill_entry.perm = fill_leaf_i.perm;
  end

  // ==========================================================================
  // ARRAY COPIES
  // ==========================================================================
  logic [NUM_LS_PIPES-1:0][DTLB_WAYS*ENTRY_W-1:0] rdata;
  logic [NUM_LS_PIPES-1:0]                        read_en;
  logic [NUM_LS_PIPES-1:0][       DTLB_SET_W-1:0] read_set;

  always_comb begin
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      read_en[p]  = a0_valid_i[p];
      read_set[p] = a0_set_i[p];
    end
    if (sweep_read_i) begin
      read_en[0]  = 1'b1;
      read_set[0] = sweep_set_i;
    end
  end

  for (genvar p = 0; p < NUM_LS_PIPES; p++) begin : g_copy
    for (genvar w = 0; w < DTLB_WAYS; w++) begin : g_way
      logic [ENTRY_W-1:0] way_rdata;

      enc_ram_1r1w #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(ENTRY_W)
      ) u_array (
        .clk_i  (clk_i),
        .re_i   (read_en[p]),
        .raddr_i(RAM_ADDR_W'(read_set[p])),
        .rdata_o(way_rdata),
        .we_i   (fill_valid_i && (fill_way == 1'(w))),
        .waddr_i(RAM_ADDR_W'(fill_set)),
        .wdata_i(fill_entry)
      );

      assign rdata[p][w*ENTRY_W+:ENTRY_W] = way_rdata;
    end
  end

  // ==========================================================================
  // LOOKUP
  // ==========================================================================
  // Valid and global bits are sampled with the array read, so a fill
  // between the read and the compare cannot pair a new valid bit with the
  // old entry.
  way_vec_t [NUM_LS_PIPES-1:0] a1_valid_q;
  way_vec_t [NUM_LS_PIPES-1:0] a1_global_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a1_valid_q  <= '0;
      a1_global_q <= '0;
    end else begin
      for (int p = 0; p < NUM_LS_PIPES; p++) begin
        if (read_en[p]) begin
          a1_valid_q[p]  <= valid_q[read_set[p]];
          a1_global_q[p] <= global_q[read_set[p]];
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      dtlb_entry_t [DTLB_WAYS-1:0] row;
      row          = rdata[p];
      a1_hit_o[p]  = 1'b0;
      a1_ppn_o[p]  = '0;
      a1_perm_o[p] = '0;
      // Lowest way first
      for (int w = DTLB_WAYS - 1; w >= 0; w--) begin
        if (a1_valid_q[p][w]
            && (row[w].tag == a1_vpn_i[p][VPN_W-1:DTLB_SET_W])
            && (a1_global_q[p][w] || (row[w].asid == a1_asid_i))) begin
          a1_hit_o[p]  = 1'b1;
          a1_ppn_o[p]  = row[w].ppn;
          a1_perm_o[p] = row[w].perm;
        end
      end
    end
  end

  // ==========================================================================
  // FENCE
  // ==========================================================================
  // A set read for the fence is compared in the next cycle on copy 0
  logic                      sweep_cmp_q;
  logic     [DTLB_SET_W-1:0] sweep_set_q;
  way_vec_t                  sweep_clear;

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
    dtlb_entry_t [DTLB_WAYS-1:0] row;
    row = rdata[0];
    for (int w = 0; w < DTLB_WAYS; w++) begin
      sweep_clear[w] = sweep_cmp_q &&
          fence_hits(fence_i, KIND_HOST, {row[w].tag, sweep_set_q}, vmid_t'(0), row[w].asid,
                     a1_global_q[0][w], 1'b0);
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
          victim_q[fill_set] <= !victim_q[fill_set];
        end
      end
      for (int w = 0; w < DTLB_WAYS; w++) begin
        if (sweep_clear[w]) begin
          valid_q[sweep_set_q][w] <= 1'b0;
        end
      end
    end
  end

endmodule

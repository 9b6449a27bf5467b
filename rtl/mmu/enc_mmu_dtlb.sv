// 4 KiB DTLB with one array copy per load pipe and shared valid, global, guest and piece bits.
module enc_mmu_dtlb
  import enc_pkg::*;
  import enc_mmu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // LOOKUP, SET READ IN A0 AND COMPARE IN A1
  input  logic   [NUM_LS_PIPES-1:0]                 a0_valid_i,
  input  logic   [NUM_LS_PIPES-1:0][DTLB_SET_W-1:0] a0_set_i,
  input  vpn_t   [NUM_LS_PIPES-1:0]                 a1_vpn_i,
  input  tctx_t  [NUM_LS_PIPES-1:0]                 a1_ctx_i,
  output logic   [NUM_LS_PIPES-1:0]                 a1_hit_o,
  output ppn_t   [NUM_LS_PIPES-1:0]                 a1_ppn_o,
  output perm_t  [NUM_LS_PIPES-1:0]                 a1_perm_o,
  output gperm_t [NUM_LS_PIPES-1:0]                 a1_gperm_o,
  input  logic   [NUM_LS_PIPES-1:0]                 a1_drop_i,   // hit entry refused by its G stage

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
  // VALID, GLOBAL, KIND AND REPLACEMENT BITS
  // ==========================================================================
  way_vec_t    [ DTLB_SETS-1:0] valid_q;
  way_vec_t    [ DTLB_SETS-1:0] global_q;
  way_vec_t    [ DTLB_SETS-1:0] guest_q;
  way_vec_t    [ DTLB_SETS-1:0] piece_q;
  logic        [ DTLB_SETS-1:0] victim_q;

  // First invalid way, else the set's round-robin bit
  logic        [DTLB_SET_W-1:0] fill_set;
  logic                         fill_way;
  logic                         fill_guest;
  dtlb_entry_t                  fill_entry;

  assign fill_set   = fill_leaf_i.vpn[DTLB_SET_W-1:0];
  assign fill_guest = (fill_leaf_i.kind == KIND_GUEST);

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
    fill_entry       = '0;
    fill_entry.tag   = fill_leaf_i.vpn[VPN_W-1:DTLB_SET_W];
    fill_entry.vmid  = fill_guest ? fill_leaf_i.vmid : '0;
    fill_entry.asid  = fill_leaf_i.asid;
    fill_entry.ppn   = fill_leaf_i.ppn;
    fill_entry.perm  = fill_leaf_i.perm;
    fill_entry.gperm = fill_guest ? fill_leaf_i.gperm : '0;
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
  // The flop bits are sampled with the array read, so a fill between the
  // read and the compare cannot pair a new valid bit with the old entry.
  way_vec_t [NUM_LS_PIPES-1:0] a1_valid_q;
  way_vec_t [NUM_LS_PIPES-1:0] a1_global_q;
  way_vec_t [NUM_LS_PIPES-1:0] a1_guest_q;
  way_vec_t                    sweep_piece_q;
  way_vec_t [NUM_LS_PIPES-1:0] a1_hit_way;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a1_valid_q  <= '0;
      a1_global_q <= '0;
      a1_guest_q  <= '0;
      sweep_piece_q <= '0;
    end else begin
      for (int p = 0; p < NUM_LS_PIPES; p++) begin
        if (read_en[p]) begin
          a1_valid_q[p]  <= valid_q[read_set[p]];
          a1_global_q[p] <= global_q[read_set[p]];
          a1_guest_q[p]  <= guest_q[read_set[p]];
        end
      end
      if (read_en[0]) begin
        sweep_piece_q <= piece_q[read_set[0]];
      end
    end
  end

  // Tag, VMID and ASID are one compare of about 62 bits. A host lookup
  // carries VMID 0, which every host entry holds.
  always_comb begin
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      dtlb_entry_t [DTLB_WAYS-1:0] row;
      logic                        guest;
      row           = rdata[p];
      guest         = (a1_ctx_i[p].kind == KIND_GUEST);
      a1_hit_o[p]   = 1'b0;
      a1_ppn_o[p]   = '0;
      a1_perm_o[p]  = '0;
      a1_gperm_o[p] = '0;
      a1_hit_way[p] = '0;
      // Lowest way first
      for (int w = DTLB_WAYS - 1; w >= 0; w--) begin
        if (a1_valid_q[p][w] && (a1_guest_q[p][w] == guest)
            && ({row[w].tag, row[w].vmid} == {a1_vpn_i[p][VPN_W-1:DTLB_SET_W], a1_ctx_i[p].vmid})
            && (a1_global_q[p][w] || (row[w].asid == a1_ctx_i[p].asid))) begin
          a1_hit_o[p]   = 1'b1;
          a1_ppn_o[p]   = row[w].ppn;
          a1_perm_o[p]  = row[w].perm;
          a1_gperm_o[p] = row[w].gperm;
          a1_hit_way[p] = way_vec_t'(1) << w;
        end
      end
    end
  end

  // An entry whose G-stage bits refused the access is dropped a cycle
  // later, so the walk that answers the refusal cannot leave it beside a
  // second entry for the same page.
  logic     [NUM_LS_PIPES-1:0]                 drop_q;
  logic     [NUM_LS_PIPES-1:0][DTLB_SET_W-1:0] drop_set_q;
  way_vec_t [NUM_LS_PIPES-1:0]                 drop_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q     <= '0;
      drop_set_q <= '0;
      drop_way_q <= '0;
    end else begin
      for (int p = 0; p < NUM_LS_PIPES; p++) begin
        drop_q[p] <= a1_drop_i[p];
        if (a1_drop_i[p]) begin
          drop_set_q[p] <= a1_vpn_i[p][DTLB_SET_W-1:0];
          drop_way_q[p] <= a1_hit_way[p];
        end
      end
    end
  end

  // ==========================================================================
  // FENCE
  // ==========================================================================
  // A set read for the fence is compared in the next cycle on copy 0
  logic                                  sweep_cmp_q;
  logic     [DTLB_SET_W-1:0]             sweep_set_q;
  way_vec_t                              sweep_clear;
  way_vec_t [ DTLB_SETS-1:0]             start_clear;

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
      sweep_clear[w] = sweep_cmp_q && fence_hits(
        fence_i,
        a1_guest_q[0][w] ? KIND_GUEST : KIND_HOST,
        {row[w].tag, sweep_set_q},
        row[w].vmid,
        row[w].asid,
        a1_global_q[0][w],
        sweep_piece_q[w]
      );
    end
  end

  // Clears that need no set read, in the fence's first cycle: every entry
  // of a host or G-stage fence that names no ASID and no VMID, and every
  // piece entry of the fence's kind when it names an address
  always_comb begin
    logic host_all;
    logic guest_all;
    logic host_pieces;
    logic guest_pieces;
    host_all     = (fence_i.kind == SFENCE_HOST) && !fence_i.has_addr && !fence_i.has_asid;
    guest_all    = (fence_i.kind == SFENCE_GSTAGE) && !fence_i.has_vmid;
    host_pieces  = (fence_i.kind == SFENCE_HOST) && fence_i.has_addr;
    guest_pieces = (fence_i.kind == SFENCE_GUEST) && fence_i.has_addr;
    for (int s = 0; s < DTLB_SETS; s++) begin
      start_clear[s] = '0;
      if (fence_i.start) begin
        start_clear[s] = (guest_q[s] & {DTLB_WAYS{guest_all}})
                       | (~guest_q[s] & {DTLB_WAYS{host_all}})
                       | (piece_q[s] & guest_q[s] & {DTLB_WAYS{guest_pieces}})
                       | (piece_q[s] & ~guest_q[s] & {DTLB_WAYS{host_pieces}});
      end
    end
  end

  // ==========================================================================
  // STATE UPDATE
  // ==========================================================================
  // Clears win over a fill in the same cycle
  way_vec_t [DTLB_SETS-1:0] clear;

  always_comb begin
    clear = start_clear;
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      if (drop_q[p]) begin
        clear[drop_set_q[p]] = clear[drop_set_q[p]] | drop_way_q[p];
      end
    end
    if (sweep_cmp_q) begin
      clear[sweep_set_q] = clear[sweep_set_q] | sweep_clear;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      global_q <= '0;
      guest_q  <= '0;
      piece_q  <= '0;
      victim_q <= '0;
    end else begin
      for (int s = 0; s < DTLB_SETS; s++) begin
        way_vec_t filled;
        filled = '0;
        if (fill_valid_i && (fill_set == DTLB_SET_W'(s))) begin
          filled[fill_way] = 1'b1;
        end
        valid_q[s] <= (valid_q[s] | filled) & ~clear[s];
      end
      if (fill_valid_i) begin
        global_q[fill_set][fill_way] <= fill_leaf_i.g;
        guest_q[fill_set][fill_way]  <= fill_guest;
        piece_q[fill_set][fill_way]  <= fill_leaf_i.piece;
        if (valid_q[fill_set] == '1) begin
          victim_q[fill_set] <= !victim_q[fill_set];
        end
      end
    end
  end

endmodule

// Branch queue of one side: prediction, outcome and training data per branch.
module enc_isu_bq
  import enc_pkg::*;
  import enc_isu_pkg::*;
(
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic                                flush_i,
  // Shared interface structs: only some of their fields are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input  redirect_t                           redirect_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                                alloc_i,          // G2
  input  logic                                write_i,          // D3
  input  logic        [BQ_IDX_W-1:0]          write_index_i,
  input  gct_tag_t                            write_gct_i,
  input  logic        [SLOT_W-1:0]            write_slot_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  group_branch_t                       write_branch_i,   // kind and rvc only
  /* verilator lint_on UNUSEDSIGNAL */
  input  vaddr_t                              write_pc_i,
  input  bq_resolve_t [NUM_FX_PIPES-1:0]      resolve_i,
  input  logic                                release_i,
  input  logic        [BQ_IDX_W-1:0]          release_index_i,
  output bp_train_t                           train_o,          // read at release, less the meta
  output logic        [BQ_IDX_W-1:0]          tail_o,
  output logic        [BQ_IDX_W-1:0]          free_o
);

  localparam int unsigned DEPTH = BQ_DEPTH;

  // The prediction sits in the branch arrays, so an entry holds the outcome only
  typedef struct packed {
    gct_tag_t          gct;
    logic [SLOT_W-1:0] slot;
    br_kind_e          kind;
    logic              taken;        // resolved
    vaddr_t            target;       // resolved
    vaddr_t            pc;
    logic              rvc;
    logic              resolved;
    logic              mispredict;
  } bq_entry_t;

  function automatic logic [BQ_IDX_W-1:0] bq_next(logic [BQ_IDX_W-1:0] index);
    return (index == BQ_IDX_W'(DEPTH - 1)) ? '0 : index + 1'b1;
  endfunction

  // Indices past the last entry never come from a live branch; they read entry 0
  function automatic logic [BQ_IDX_W-1:0] in_range(logic [BQ_IDX_W-1:0] index);
    return (index < BQ_IDX_W'(DEPTH)) ? index : '0;
  endfunction

  // ==========================================================================
  // STATE
  // ==========================================================================
  logic      [DEPTH-1:0]     valid_q;
  logic      [DEPTH-1:0]     written_q;
  bq_entry_t [DEPTH-1:0]     entry_q;
  logic      [BQ_IDX_W-1:0]  head_q;
  logic      [BQ_IDX_W-1:0]  tail_q;
  logic      [BQ_CNT_W-1:0]  count_q;

  logic      [DEPTH-1:0]     valid_d;
  logic      [DEPTH-1:0]     written_d;
  logic      [BQ_IDX_W-1:0]  head_d;
  logic      [BQ_IDX_W-1:0]  tail_d;
  logic      [BQ_CNT_W-1:0]  count_d;

  logic [BQ_IDX_W-1:0]                    release_entry;
  logic [BQ_IDX_W-1:0]                    write_entry;
  logic [NUM_FX_PIPES-1:0][BQ_IDX_W-1:0]  resolve_entry;

  assign release_entry = release_index_i;
  assign write_entry   = in_range(write_index_i);

  always_comb begin
    for (int f = 0; f < NUM_FX_PIPES; f++) begin
      resolve_entry[f] = resolve_i[f].bq_id.idx;
    end
  end

  // ==========================================================================
  // REDIRECT
  // ==========================================================================
  logic [DEPTH-1:0]    removed;
  logic [BQ_CNT_W-1:0] removed_count;

  always_comb begin
    removed_count = '0;
    for (int e = 0; e < DEPTH; e++) begin
      removed[e] = redirect_i.valid && valid_q[e] &&
                   (!written_q[e] ||
                    younger_than(entry_q[e].gct, entry_q[e].slot, redirect_i.gct, redirect_i.slot));
      removed_count = removed_count + BQ_CNT_W'(removed[e]);
    end
  end

  // ==========================================================================
  // POINTERS
  // ==========================================================================
  always_comb begin
    valid_d   = valid_q & ~removed;
    written_d = written_q;
    head_d    = head_q;
    tail_d    = tail_q;
    count_d   = count_q - removed_count;

    // Removed entries are the youngest, so the tail steps back over them
    if (tail_q >= BQ_IDX_W'(removed_count)) begin
      tail_d = tail_q - BQ_IDX_W'(removed_count);
    end else begin
      tail_d = tail_q + BQ_IDX_W'(DEPTH) - BQ_IDX_W'(removed_count);
    end

    if (release_i) begin
      valid_d[release_entry] = 1'b0;
      head_d  = bq_next(head_q);
      count_d = count_d - 1'b1;
    end

    if (alloc_i) begin
      valid_d[tail_q]   = 1'b1;
      written_d[tail_q] = 1'b0;
      tail_d  = bq_next(tail_q);
      count_d = count_d + 1'b1;
    end

    if (write_i) begin
      written_d[write_entry] = 1'b1;
    end

    if (flush_i) begin
      valid_d = '0;
      head_d  = '0;
      tail_d  = '0;
      count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      written_q <= '0;
      head_q    <= '0;
      tail_q    <= '0;
      count_q   <= '0;
      free_o    <= BQ_IDX_W'(DEPTH);
      tail_o    <= '0;
    end else begin
      valid_q   <= valid_d;
      written_q <= written_d;
      head_q    <= head_d;
      tail_q    <= tail_d;
      count_q   <= count_d;
      free_o    <= BQ_IDX_W'(DEPTH) - BQ_IDX_W'(count_d);
      tail_o    <= tail_d;
    end
  end

  // ==========================================================================
  // PAYLOAD
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (write_i) begin
      entry_q[write_entry].gct         <= write_gct_i;
      entry_q[write_entry].slot        <= write_slot_i;
      entry_q[write_entry].kind        <= write_branch_i.kind;
      entry_q[write_entry].pc          <= write_pc_i;
      entry_q[write_entry].rvc         <= write_branch_i.rvc;
      entry_q[write_entry].resolved    <= 1'b0;
      entry_q[write_entry].mispredict  <= 1'b0;
    end
    for (int f = 0; f < NUM_FX_PIPES; f++) begin
      if (resolve_i[f].valid && valid_q[in_range(resolve_entry[f])]) begin
        entry_q[resolve_entry[f]].taken      <= resolve_i[f].taken;
        entry_q[resolve_entry[f]].target     <= resolve_i[f].target;
        entry_q[resolve_entry[f]].resolved   <= 1'b1;
        entry_q[resolve_entry[f]].mispredict <= resolve_i[f].mispredict;
      end
    end
  end

  // ==========================================================================
  // READS
  // ==========================================================================
  always_comb begin
    train_o            = '0;
    train_o.valid      = release_i;
    train_o.pc         = entry_q[in_range(release_entry)].pc;
    train_o.kind       = entry_q[in_range(release_entry)].kind;
    train_o.taken      = entry_q[in_range(release_entry)].resolved && entry_q[in_range(release_entry)].taken;
    train_o.target     = entry_q[in_range(release_entry)].resolved ? entry_q[in_range(release_entry)].target : '0;
    train_o.mispredict = entry_q[in_range(release_entry)].mispredict;
    train_o.rvc        = entry_q[in_range(release_entry)].rvc;
  end

endmodule

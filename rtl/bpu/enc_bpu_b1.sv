// B1 of the search: BTB tag compare and order, table reads, the BTB-only guess and the B2 registers.
module enc_bpu_b1
  import enc_pkg::*;
  import enc_bpu_pkg::*;
(
  input  logic                                     clk_i,
  input  logic                                     rst_ni,
  input  logic                                     walk_i,
  input  btb_set_t                                 walk_set_i,
  input  logic                                     valid_i,
  input  vaddr_t                                   pc_i,
  input  logic                                     live_i,
  input  btb_entry_t   [BTB_WAYS-1:0]              rdata_i,
  input  logic         [GHIST_W-1:0]               ghist_i,
  input  vaddr_t                                   ras_top_addr_i,
  input  logic         [RAS_PTR_W-1:0]             ras_top_i,
  input  logic         [RAS_PTR_W-1:0]             ras_alloc_i,
  input  bp_train_t                                train_i,
  input  logic                                     sdt_update_i,
  input  vaddr_t                                   sdt_update_pc_i,
  input  logic                                     sdt_update_taken_i,
  output logic                                     guess_steer_o,
  output vaddr_t                                   guess_target_o,
  output pht_entry_t                               pht_entry_o,
  output pht_tag_t                                 pht_tag_o,
  output ctb_entry_t                               ctb_entry_o,
  output ctb_tag_t                                 ctb_tag_o,
  output logic         [SDT_ROW_W-1:0]             sdt_row_o,
  output logic                                     b2_valid_o,
  output btb_entry_t                               b2_first_o,
  output btb_entry_t                               b2_second_o,
  output logic                                     b2_first_valid_o,
  output logic                                     b2_second_valid_o,
  output logic         [BTB_WAY_W-1:0]             b2_first_way_o,
  output logic         [BTB_WAY_W-1:0]             b2_second_way_o,
  output vaddr_t                                   b2_first_target_o,
  output vaddr_t                                   b2_second_target_o,
  output vaddr_t                                   b2_pc_o,
  output logic         [VADDR_W-1:BLOCK_OFF_W]     b2_block_next_o,
  output logic         [GHIST_W-1:0]               b2_hist_o,
  output logic                                     b2_guess_steer_o,
  output logic         [SDT_ROW_W-1:0]             b2_btb_slots_o,
  output logic         [RAS_PTR_W-1:0]             b2_ras_top_o,
  output logic         [RAS_PTR_W-1:0]             b2_ras_alloc_o,
  output vaddr_t                                   b2_ras_addr_o
);

  // ==========================================================================
  // TAG COMPARE AND ORDER
  // ==========================================================================
  logic       [ BTB_WAYS-1:0] way_hit;
  logic       [ BTB_WAYS-1:0] way_first;
  logic       [ BTB_WAYS-1:0] way_second;
  btb_entry_t                 first_entry;
  btb_entry_t                 second_entry;
  logic                       first_valid;
  logic                       second_valid;
  logic       [BTB_WAY_W-1:0] first_way;
  logic       [BTB_WAY_W-1:0] second_way;
  logic                       b2_valid_q;

  always_comb begin
    for (int way = 0; way < BTB_WAYS; way++) begin
      way_hit[way] = rdata_i[way].valid && (rdata_i[way].tag == btb_tag_of(pc_i)) &&
          (rdata_i[way].slot >= btb_slot_of(pc_i));
    end
  end

  // Rank each hit by the hits before it, the lower way first on a tie
  always_comb begin
    logic [1:0] rank;

    way_first  = '0;
    way_second = '0;
    for (int way = 0; way < BTB_WAYS; way++) begin
      rank = '0;
      for (int other = 0; other < BTB_WAYS; other++) begin
        if ((other != way) && way_hit[other]
            && ((rdata_i[other].slot < rdata_i[way].slot)
                || ((rdata_i[other].slot == rdata_i[way].slot) && (other < way)))) begin
          rank = rank + 1'b1;
        end
      end
      way_first[way]  = way_hit[way] && (rank == 2'd0);
      way_second[way] = way_hit[way] && (rank == 2'd1);
    end
  end

  always_comb begin
    first_entry  = '0;
    second_entry = '0;
    first_way    = '0;
    second_way   = '0;
    for (int way = 0; way < BTB_WAYS; way++) begin
      if (way_first[way]) begin
        first_entry = rdata_i[way];
        first_way   = BTB_WAY_W'(way);
      end
      if (way_second[way]) begin
        second_entry = rdata_i[way];
        second_way   = BTB_WAY_W'(way);
      end
    end
    first_valid  = (way_first != '0);
    second_valid = (way_second != '0);
  end

  // ==========================================================================
  // BLOCK HISTORY, PHT READ AND TARGETS
  // ==========================================================================
  logic       [  GHIST_W-1:0] b1_hist;
  logic       [  GHIST_W-1:0] b2_guess_hist_q;
  vaddr_t                     first_target;
  vaddr_t                     second_target;
  pht_entry_t                 pht_entry;
  pht_tag_t                   pht_tag;
  ctb_entry_t                 ctb_entry;
  ctb_tag_t                   ctb_tag;
  logic       [SDT_ROW_W-1:0] sdt_row;
  logic       [SDT_ROW_W-1:0] btb_slots;

  // The search in B2 has not written the history yet. The history its B1
  // guess leaves is right whenever this search survives, because B2 kills
  // it when the full prediction disagrees.
  assign b1_hist = b2_valid_q ? b2_guess_hist_q : ghist_i;

  enc_bpu_pht u_pht (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .walk_i     (walk_i),
    .walk_idx_i (walk_set_i),
    .read_i     (valid_i),
    .read_pc_i  (pc_i),
    .read_hist_i(b1_hist),
    .entry_o    (pht_entry),
    .tag_o      (pht_tag),
    .train_i    (train_i)
  );

  enc_bpu_ctb u_ctb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .walk_i     (walk_i),
    .walk_idx_i (walk_set_i[CTB_IDX_W-1:0]),
    .read_i     (valid_i),
    .read_pc_i  (pc_i),
    .read_hist_i(b1_hist),
    .entry_o    (ctb_entry),
    .tag_o      (ctb_tag),
    .train_i    (train_i)
  );

  enc_bpu_sdt u_sdt (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .walk_i        (walk_i),
    .walk_row_i    (walk_set_i[SDT_ROW_IDX_W-1:0]),
    .search_read_i (valid_i),
    .search_pc_i   (pc_i),
    .update_pc_i   (sdt_update_pc_i),
    .row_o         (sdt_row),
    .update_i      (sdt_update_i),
    .update_taken_i(sdt_update_taken_i)
  );

  // Every halfword of the block the BTB holds, reported or not, is no surprise
  always_comb begin
    btb_slots = '0;
    for (int way = 0; way < BTB_WAYS; way++) begin
      if (rdata_i[way].valid && (rdata_i[way].tag == btb_tag_of(pc_i))) begin
        btb_slots[rdata_i[way].slot] = 1'b1;
      end
    end
  end

  // The stack only moves in B2 for a call or return, which B1 never steers
  // for, so B2 restarts and kills this search; the top read here is the one
  // B2 will pop
  /* verilator lint_off UNUSEDSIGNAL */  // each takes only its own fields
  function automatic vaddr_t branch_target(btb_entry_t entry, vaddr_t pc, vaddr_t stack_top);
    if (entry.kind == BRK_RET) begin
      return stack_top;
    end
    return {pc[VADDR_W-1:BTB_TARGET_W+1], entry.target, 1'b0};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign first_target  = branch_target(first_entry, pc_i, ras_top_addr_i);
  assign second_target = branch_target(second_entry, pc_i, ras_top_addr_i);

  // ==========================================================================
  // GUESS FROM THE BTB COUNTERS
  // ==========================================================================
  // B1 steers only for a first branch that is a jump or a strongly taken
  // conditional branch, since a PHT hit in B2 mostly overrides weak counters.
  // Calls and returns move the return stack in B2, which the search behind
  // them would read too early, so they are left to the B2 restart. The
  // steer is worked out per way to keep it short, because it ends at the
  // BTB address.
  logic [BTB_WAYS-1:0] steer_way;
  vaddr_t              guess_target;
  logic                guess_steer;
  logic [ GHIST_W-1:0] guess_hist;

  always_comb begin
    for (int way = 0; way < BTB_WAYS; way++) begin
      steer_way[way] = way_first[way] && !(rdata_i[way].kind inside {BRK_CALL, BRK_RET})
                       && ((rdata_i[way].kind != BRK_COND) || (rdata_i[way].ctr == 2'b11));
    end
  end

  assign guess_steer  = (steer_way != '0);
  assign guess_target = {pc_i[VADDR_W-1:BTB_TARGET_W+1], first_entry.target, 1'b0};

  // History after this search when it is not restarted: with a steer, the
  // first branch taken; without, every reported branch not taken
  always_comb begin
    guess_hist = b1_hist;
    if (first_valid && (first_entry.kind == BRK_COND)) begin
      guess_hist = {guess_hist[GHIST_W-2:0], guess_steer};
      if (!guess_steer && second_valid && (second_entry.kind == BRK_COND)) begin
        guess_hist = {guess_hist[GHIST_W-2:0], 1'b0};
      end
    end
  end

  // ==========================================================================
  // B1 TO B2
  // ==========================================================================
  btb_entry_t                         b2_first_q;
  btb_entry_t                         b2_second_q;
  logic                               b2_first_valid_q;
  logic                               b2_second_valid_q;
  logic       [        BTB_WAY_W-1:0] b2_first_way_q;
  logic       [        BTB_WAY_W-1:0] b2_second_way_q;
  vaddr_t                             b2_first_target_q;
  vaddr_t                             b2_second_target_q;
  vaddr_t                             b2_pc_q;
  logic       [VADDR_W-1:BLOCK_OFF_W] b2_block_next_q;
  logic       [          GHIST_W-1:0] b2_hist_q;
  logic                               b2_guess_steer_q;
  logic       [        SDT_ROW_W-1:0] b2_btb_slots_q;
  logic       [        RAS_PTR_W-1:0] b2_ras_top_q;
  logic       [        RAS_PTR_W-1:0] b2_ras_alloc_q;
  vaddr_t                             b2_ras_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b2_valid_q       <= 1'b0;
      b2_guess_steer_q <= 1'b0;
    end else begin
      b2_valid_q <= live_i;
      if (valid_i) begin
        b2_guess_steer_q <= guess_steer;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      b2_pc_q            <= pc_i;
      b2_block_next_q    <= pc_i[VADDR_W-1:BLOCK_OFF_W] + 1'b1;
      b2_first_valid_q   <= first_valid;
      b2_second_valid_q  <= second_valid;
      b2_first_q         <= first_entry;
      b2_second_q        <= second_entry;
      b2_first_way_q     <= first_way;
      b2_second_way_q    <= second_way;
      b2_first_target_q  <= first_target;
      b2_second_target_q <= second_target;
      b2_hist_q          <= b1_hist;
      b2_guess_hist_q    <= guess_hist;
      b2_btb_slots_q     <= btb_slots;
      b2_ras_top_q       <= ras_top_i;
      b2_ras_alloc_q     <= ras_alloc_i;
      b2_ras_addr_q      <= ras_top_addr_i;
    end
  end

  assign guess_steer_o      = guess_steer;
  assign guess_target_o     = guess_target;
  assign pht_entry_o        = pht_entry;
  assign pht_tag_o          = pht_tag;
  assign ctb_entry_o        = ctb_entry;
  assign ctb_tag_o          = ctb_tag;
  assign sdt_row_o          = sdt_row;
  assign b2_valid_o         = b2_valid_q;
  assign b2_first_o         = b2_first_q;
  assign b2_second_o        = b2_second_q;
  assign b2_first_valid_o   = b2_first_valid_q;
  assign b2_second_valid_o  = b2_second_valid_q;
  assign b2_first_way_o     = b2_first_way_q;
  assign b2_second_way_o    = b2_second_way_q;
  assign b2_first_target_o  = b2_first_target_q;
  assign b2_second_target_o = b2_second_target_q;
  assign b2_pc_o            = b2_pc_q;
  assign b2_block_next_o    = b2_block_next_q;
  assign b2_hist_o          = b2_hist_q;
  assign b2_guess_steer_o   = b2_guess_steer_q;
  assign b2_btb_slots_o     = b2_btb_slots_q;
  assign b2_ras_top_o       = b2_ras_top_q;
  assign b2_ras_alloc_o     = b2_ras_alloc_q;
  assign b2_ras_addr_o      = b2_ras_addr_q;

endmodule

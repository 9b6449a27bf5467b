// B2 of the search: direction, FTQ entry, history, return stack and the prefetch hint.
module enc_bpu_b2
  import enc_pkg::*;
  import enc_bpu_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  logic                                 valid_i,
  /* verilator lint_off UNUSEDSIGNAL */  // valid, tag and target were used in B1
  input  btb_entry_t                           first_i,
  input  btb_entry_t                           second_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                                 first_valid_i,
  input  logic                                 second_valid_i,
  input  logic         [BTB_WAY_W-1:0]         first_way_i,
  input  logic         [BTB_WAY_W-1:0]         second_way_i,
  input  vaddr_t                               first_target_i,
  input  vaddr_t                               second_target_i,
  input  vaddr_t                               pc_i,
  input  logic         [VADDR_W-1:BLOCK_OFF_W] block_next_i,
  input  logic         [GHIST_W-1:0]           hist_i,
  input  logic                                 guess_steer_i,
  input  logic         [SDT_ROW_W-1:0]         btb_slots_i,
  input  logic         [RAS_PTR_W-1:0]         search_ras_top_i,
  input  logic         [RAS_PTR_W-1:0]         search_ras_alloc_i,
  input  vaddr_t                               search_ras_addr_i,
  input  pht_entry_t                           pht_entry_i,
  input  pht_tag_t                             pht_tag_i,
  input  ctb_entry_t                           ctb_entry_i,
  input  ctb_tag_t                             ctb_tag_i,
  input  logic         [SDT_ROW_W-1:0]         sdt_row_i,
  input  logic                                 redirect_valid_i,
  input  logic                                 redirect_repair_i,
  input  logic         [GHIST_W-1:0]           redirect_ghist_i,
  input  br_kind_e                             redirect_kind_i,
  input  vaddr_t                               redirect_br_pc_i,
  input  logic                                 redirect_rvc_i,
  /* verilator lint_off UNUSEDSIGNAL */  // the return stack and history take a few fields
  input  bp_meta_t                             redirect_meta_i,
  input  bp_train_t                            train_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                                 restart_o,
  output vaddr_t                               next_pc_o,
  output logic         [GHIST_W-1:0]           ghist_o,
  output logic         [GHIST_W-1:0]           ghist_arch_o,
  output vaddr_t                               ras_top_addr_o,
  output logic         [RAS_PTR_W-1:0]         ras_top_o,
  output logic         [RAS_PTR_W-1:0]         ras_alloc_o,
  output logic         [FTQ_IDX_W:0]           ftq_count_o,
  output ftq_entry_t                           ftq_o,
  output logic                                 ftq_valid_o,
  input  logic                                 ftq_ready_i,
  output prefetch_t                            prefetch_o
);

  // ==========================================================================
  // DIRECTION
  // ==========================================================================
  logic                       pht_match;
  logic                       first_taken;
  logic                       second_taken;
  logic                       use_second;
  /* verilator lint_off UNUSEDSIGNAL */  // valid and tag were used in B1
  btb_entry_t                 pred_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [BTB_WAY_W-1:0] pred_way;
  vaddr_t                     b2_br_pc;
  logic                       ctb_match;
  logic                       b2_taken;
  vaddr_t                     b2_target;
  logic                       b2_restart;

  // A PHT hit overrides the BTB counter of the one branch its slot names
  /* verilator lint_off UNUSEDSIGNAL */  // each takes only its own fields
  function automatic logic branch_taken(btb_entry_t entry, pht_entry_t pht, logic pht_hit);
    if (entry.kind != BRK_COND) begin
      return 1'b1;
    end
    if (pht_hit && (pht.slot == entry.slot)) begin
      return pht.ctr[1];
    end
    return entry.ctr[1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign pht_match = pht_entry_i.valid && (pht_entry_i.tag == pht_tag_i);
  assign first_taken = first_valid_i && branch_taken(first_i, pht_entry_i, pht_match);
  assign second_taken = branch_taken(second_i, pht_entry_i, pht_match);
  assign use_second = first_valid_i && !first_taken && second_valid_i;
  assign b2_taken = first_taken || (use_second && second_taken);
  assign pred_entry = use_second ? second_i : first_i;
  assign pred_way = use_second ? second_way_i : first_way_i;
  assign b2_br_pc = {pc_i[VADDR_W-1:BLOCK_OFF_W], pred_entry.slot, 1'b0};

  // A CTB hit replaces the BTB target of an indirect jump or call
  assign ctb_match = first_valid_i && ctb_entry_i.valid && (ctb_entry_i.tag == ctb_tag_i)
                     && (ctb_entry_i.slot == pred_entry.slot)
                     && (pred_entry.kind inside {BRK_JALR, BRK_CALL});

  always_comb begin
    b2_target = use_second ? second_target_i : first_target_i;
    if (ctb_match) begin
      b2_target = {pc_i[VADDR_W-1:BTB_TARGET_W+1], ctb_entry_i.target, 1'b0};
    end
  end

  // The search behind is right only if B2 takes the first branch where B1
  // steered, to the BTB's target, or takes nothing where B1 did not
  assign b2_restart = valid_i
                      && ((b2_taken != guess_steer_i)
                          || (b2_taken && (use_second
                                           || (ctb_match
                                               && (ctb_entry_i.target != pred_entry.target)))));

  // ==========================================================================
  // FTQ ENTRY AND HISTORY
  // ==========================================================================
  ftq_entry_t                 b2_entry;
  logic       [  GHIST_W-1:0] ghist_before;
  logic       [  GHIST_W-1:0] ghist_after;
  logic       [FTQ_IDX_W-1:0] ftq_push_idx;
  logic                       ftq_push;
  logic       [  GHIST_W-1:0] ghist_q;
  logic       [  GHIST_W-1:0] ghist_arch_q;

  // A second branch is only used after a not-taken conditional first one
  always_comb begin
    ghist_before = use_second ? {hist_i[GHIST_W-2:0], 1'b0} : hist_i;
    ghist_after  = ghist_before;
    if (first_valid_i && (pred_entry.kind == BRK_COND)) begin
      ghist_after = {ghist_before[GHIST_W-2:0], b2_taken};
    end
  end

  // A taken block ends right after its branch. The next block number is
  // registered in B1 to keep the increment off the IFU's path.
  vaddr_t                 b2_block_end;
  logic   [BLOCK_OFF_W:0] b2_branch_end;
  vaddr_t                 b2_taken_end;
  vaddr_t                 b2_next_pc;

  assign b2_block_end = {block_next_i, BLOCK_OFF_W'(0)};
  assign b2_next_pc = b2_taken ? b2_target : b2_block_end;
  assign b2_branch_end = {1'b0, b2_br_pc[BLOCK_OFF_W-1:0]}
                         + (pred_entry.rvc ? (BLOCK_OFF_W + 1)'(2) : (BLOCK_OFF_W + 1)'(4));
  assign b2_taken_end = {
    b2_branch_end[BLOCK_OFF_W] ? block_next_i : pc_i[VADDR_W-1:BLOCK_OFF_W],
    b2_branch_end[BLOCK_OFF_W-1:0]
  };

  always_comb begin
    b2_entry                      = '0;
    b2_entry.start_pc             = pc_i;
    b2_entry.end_pc               = b2_taken ? b2_taken_end : b2_block_end;
    b2_entry.taken                = b2_taken;
    b2_entry.br_pc                = first_valid_i ? b2_br_pc : '0;
    b2_entry.br_kind              = first_valid_i ? pred_entry.kind : BRK_NONE;
    b2_entry.target               = b2_taken ? b2_target : b2_block_end;
    b2_entry.meta.ghist           = hist_i;
    b2_entry.meta.cond_first      = use_second;
    b2_entry.meta.cond_first_slot = first_i.slot;
    b2_entry.meta.btb_hit         = first_valid_i;
    b2_entry.meta.btb_way         = pred_way;
    b2_entry.meta.btb_ctr         = pred_entry.ctr;
    b2_entry.meta.pht_hit         = pht_match;
    b2_entry.meta.pht_slot        = pht_entry_i.slot;
    b2_entry.meta.pht_ctr         = pht_entry_i.ctr;
    b2_entry.meta.ctb_hit         = ctb_match;
    b2_entry.meta.ras_ptr         = search_ras_top_i;
    b2_entry.meta.ras_alloc       = search_ras_alloc_i;
    b2_entry.meta.ras_top         = search_ras_addr_i;
    b2_entry.ftq_idx              = ftq_push_idx;
    b2_entry.sdt_taken            = sdt_row_i & ~btb_slots_i;
  end

  assign ftq_push = valid_i && !redirect_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ghist_q      <= '0;
      ghist_arch_q <= '0;
    end else begin
      if (redirect_valid_i) begin
        ghist_q <= redirect_ghist_i;
      end else if (ftq_push) begin
        ghist_q <= ghist_after;
      end
      if (train_i.valid && (train_i.kind == BRK_COND)) begin
        ghist_arch_q <= ghist_repair(train_i.meta, train_i.pc, BRK_COND, train_i.taken);
      end
    end
  end

  enc_bpu_ftq u_ftq (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (redirect_valid_i),
    .push_i      (ftq_push),
    .push_entry_i(b2_entry),
    .push_idx_o  (ftq_push_idx),
    .count_o     (ftq_count_o),
    .valid_o     (ftq_valid_o),
    .entry_o     (ftq_o),
    .ready_i     (ftq_ready_i)
  );

  // ==========================================================================
  // RETURN STACK
  // ==========================================================================
  logic   ras_push;
  logic   ras_pop;
  vaddr_t ras_push_addr;

  // A redirect restores the checkpoint and replays its own branch
  always_comb begin
    ras_push      = ftq_push && b2_taken && (pred_entry.kind == BRK_CALL);
    ras_pop       = ftq_push && b2_taken && (pred_entry.kind == BRK_RET);
    ras_push_addr = return_addr(b2_br_pc, pred_entry.rvc);
    if (redirect_valid_i) begin
      ras_push      = redirect_repair_i && (redirect_kind_i == BRK_CALL);
      ras_pop       = redirect_repair_i && (redirect_kind_i == BRK_RET);
      ras_push_addr = return_addr(redirect_br_pc_i, redirect_rvc_i);
    end
  end

  enc_bpu_ras u_ras (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .top_addr_o    (ras_top_addr_o),
    .top_o         (ras_top_o),
    .alloc_o       (ras_alloc_o),
    .push_i        (ras_push),
    .pop_i         (ras_pop),
    .push_addr_i   (ras_push_addr),
    .repair_i      (redirect_repair_i),
    .repair_top_i  (redirect_meta_i.ras_ptr),
    .repair_alloc_i(redirect_meta_i.ras_alloc),
    .repair_addr_i (redirect_meta_i.ras_top)
  );

  // ==========================================================================
  // PREFETCH
  // ==========================================================================
  // A taken target outside the branch's own line is sent to the IFU, a cycle
  // after B2 to keep the hint off the restart path
  logic   prefetch_want;
  logic   prefetch_valid_q;
  vaddr_t prefetch_addr_q;

  assign prefetch_want = ftq_push && b2_taken
                         && (b2_target[VADDR_W-1:LINE_OFF_W] != b2_br_pc[VADDR_W-1:LINE_OFF_W]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefetch_valid_q <= 1'b0;
    end else begin
      prefetch_valid_q <= prefetch_want;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prefetch_want) begin
      prefetch_addr_q <= b2_target;
    end
  end

  assign prefetch_o.valid = prefetch_valid_q;
  assign prefetch_o.addr  = prefetch_addr_q;
  assign restart_o    = b2_restart;
  assign next_pc_o    = b2_next_pc;
  assign ghist_o      = ghist_q;
  assign ghist_arch_o = ghist_arch_q;

endmodule

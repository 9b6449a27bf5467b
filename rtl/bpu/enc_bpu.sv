// Branch prediction unit: BTB search ahead of fetch into the fetch target queue.
module enc_bpu
  import enc_pkg::*;
  import enc_bpu_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic          [XLEN-1:0] boot_addr_i,
  /* verilator lint_off UNUSEDSIGNAL */  // only the restart address and history are taken
  input  flush_t                   gct_flush_i,
  input  redirect_t                fxu_redirect_i,
  input  idu_redirect_t            idu_redirect_i,
  input  bp_train_t                isu_bpu_train_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output ftq_entry_t               bpu_ifu_ftq_o,
  output logic                     bpu_ifu_ftq_valid_o,
  input  logic                     ifu_bpu_ftq_ready_i,
  output prefetch_t                bpu_ifu_prefetch_o
);

  // ==========================================================================
  // REDIRECTS
  // ==========================================================================
  logic                   redirect_valid;
  vaddr_t                 redirect_pc;
  logic                   redirect_stop;
  logic                   redirect_repair;
  bp_meta_t               redirect_meta;
  vaddr_t                 redirect_br_pc;
  br_kind_e               redirect_kind;
  logic                   redirect_taken;
  logic                   redirect_rvc;
  logic     [GHIST_W-1:0] redirect_ghist;
  logic     [GHIST_W-1:0] ghist_q;
  logic     [GHIST_W-1:0] ghist_arch_q;

  // A GCT flush removes everything, a mispredict everything younger than a
  // dispatched branch, and a decode redirect only undispatched work
  always_comb begin
    redirect_valid  = gct_flush_i.valid || fxu_redirect_i.valid || idu_redirect_i.valid;
    redirect_repair = !gct_flush_i.valid && (fxu_redirect_i.valid || idu_redirect_i.valid);
    redirect_pc     = idu_redirect_i.pc;
    redirect_stop   = 1'b0;
    redirect_meta   = idu_redirect_i.meta;
    redirect_br_pc  = idu_redirect_i.br_pc;
    redirect_kind   = idu_redirect_i.br_kind;
    redirect_taken  = idu_redirect_i.taken;
    redirect_rvc    = idu_redirect_i.rvc;
    if (gct_flush_i.valid) begin
      redirect_pc = gct_flush_i.pc;
    end else if (fxu_redirect_i.valid) begin
      redirect_pc    = fxu_redirect_i.target;
      redirect_meta  = fxu_redirect_i.meta;
      redirect_br_pc = fxu_redirect_i.br_pc;
      redirect_kind  = fxu_redirect_i.br_kind;
      redirect_taken = fxu_redirect_i.taken;
      redirect_rvc   = fxu_redirect_i.rvc;
    end else begin
      redirect_stop = idu_redirect_i.stop;
    end
    redirect_ghist = gct_flush_i.valid ? ghist_arch_q :
        ghist_repair(redirect_meta, redirect_br_pc, redirect_kind, redirect_taken);
  end

  // ==========================================================================
  // RESET WALK
  // ==========================================================================
  logic     walk_active_q;
  btb_set_t walk_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b1;
      walk_set_q    <= '0;
    end else if (walk_active_q) begin
      walk_set_q <= walk_set_q + 1'b1;
      if (walk_set_q == btb_set_t'(BTB_SETS - 1)) begin
        walk_active_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // BTB ARRAY
  // ==========================================================================
  logic                      update_read_req;
  btb_set_t                  update_read_set;
  logic                      update_read_grant;
  logic                      update_write_req;
  btb_write_t                update_write;
  logic                      update_write_grant;
  logic                      search_go;
  vaddr_t                    search_addr;
  logic       [BTB_WAYS-1:0] ram_req;
  logic                      ram_we;
  btb_set_t                  ram_set;
  btb_entry_t                ram_wdata;
  btb_entry_t [BTB_WAYS-1:0] ram_rdata;
  logic                      search_want;
  logic                      redirect_search;
  logic                      sdt_update;
  vaddr_t                    sdt_update_pc;
  logic                      sdt_update_taken;

  // Slot order: reset walk, search at a redirect, buffered write, update
  // read, then the running search
  always_comb begin
    update_write_grant = 1'b0;
    update_read_grant  = 1'b0;
    search_go          = 1'b0;
    ram_req            = '0;
    ram_we             = 1'b0;
    ram_set            = btb_set_of(search_addr);
    ram_wdata          = update_write.entry;

    if (walk_active_q) begin
      ram_req   = '1;
      ram_we    = 1'b1;
      ram_set   = walk_set_q;
      ram_wdata = '0;
    end else if (redirect_search) begin
      ram_req   = '1;
      search_go = 1'b1;
    end else if (update_write_req) begin
      ram_req            = update_write.way;
      ram_we             = 1'b1;
      ram_set            = update_write.set;
      update_write_grant = 1'b1;
    end else if (update_read_req) begin
      ram_req           = '1;
      ram_set           = update_read_set;
      update_read_grant = 1'b1;
    end else if (search_want) begin
      ram_req   = '1;
      search_go = 1'b1;
    end
  end

  for (genvar way = 0; way < BTB_WAYS; way++) begin : g_way
    logic [BTB_ROW_W-1:0] row_rdata;

    enc_ram_1p #(
      .DEPTH(BTB_SETS),
      .WIDTH(BTB_ROW_W)
    ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req[way]),
      .we_i   (ram_we),
      .addr_i (ram_set),
      .wdata_i(ram_wdata),
      .rdata_o(row_rdata)
    );

    assign ram_rdata[way] = btb_entry_t'(row_rdata);
  end

  enc_bpu_train u_train (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .train_i           (isu_bpu_train_i),
    .idu_redirect_i    (idu_redirect_i),
    .read_req_o        (update_read_req),
    .read_set_o        (update_read_set),
    .read_grant_i      (update_read_grant),
    .read_data_i       (ram_rdata),
    .write_req_o       (update_write_req),
    .write_o           (update_write),
    .write_grant_i     (update_write_grant),
    .sdt_update_o      (sdt_update),
    .sdt_update_pc_o   (sdt_update_pc),
    .sdt_update_taken_o(sdt_update_taken)
  );

  // ==========================================================================
  // B0: SEARCH ADDRESS
  // ==========================================================================
  vaddr_t               search_pc_q;
  logic                 search_stop_q;
  logic                 b1_valid_q;
  vaddr_t               b1_pc_q;
  logic                 b2_valid_q;
  logic                 b2_taken;
  vaddr_t               b2_target;
  logic   [FTQ_IDX_W:0] ftq_count;
  logic                 ftq_room;
  logic                 b2_restart;
  vaddr_t               b2_next_pc;
  logic                 b1_live;
  logic                 b1_steer;
  vaddr_t               guess_target;

  // A search goes out only when its FTQ entry is certain to find room
  assign ftq_room = (ftq_count + (FTQ_IDX_W + 1)'(b1_valid_q) + (FTQ_IDX_W + 1)'(b2_valid_q))
                    < (FTQ_IDX_W + 1)'(FTQ_DEPTH);

  // B1 steers B0 to the target its BTB-only guess calls taken, and B2
  // restarts B0 only when the full prediction disagrees with that guess
  assign redirect_search = redirect_valid && !redirect_stop;
  assign b1_live = b1_valid_q && !redirect_valid && !b2_restart;
  assign search_addr = redirect_valid ? redirect_pc : (b1_steer ? guess_target : search_pc_q);
  assign search_want = !redirect_valid && !search_stop_q && !b2_restart && ftq_room;

  function automatic vaddr_t block_end(logic [VADDR_W-1:BLOCK_OFF_W] block);
    return {block + 1'b1, BLOCK_OFF_W'(0)};
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_pc_q   <= '0;
      search_stop_q <= 1'b1;
      b1_valid_q    <= 1'b0;
      b1_pc_q       <= '0;
    end else begin
      if (walk_active_q) begin
        search_pc_q   <= boot_addr_i;
        search_stop_q <= 1'b0;
      end else if (redirect_valid) begin
        search_pc_q   <= search_go ? block_end(redirect_pc[VADDR_W-1:BLOCK_OFF_W]) : redirect_pc;
        search_stop_q <= redirect_stop;
      end else if (b2_restart) begin
        search_pc_q <= b2_next_pc;
      end else if (b1_steer) begin
        search_pc_q <= search_go ? block_end(guess_target[VADDR_W-1:BLOCK_OFF_W]) : guess_target;
      end else if (search_go) begin
        search_pc_q <= block_end(search_pc_q[VADDR_W-1:BLOCK_OFF_W]);
      end
      b1_valid_q <= search_go;
      if (search_go) begin
        b1_pc_q <= search_addr;
      end
    end
  end

  // ==========================================================================
  // B1: TAG COMPARE AND ORDER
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

  always_comb begin
    for (int way = 0; way < BTB_WAYS; way++) begin
      way_hit[way] = ram_rdata[way].valid && (ram_rdata[way].tag == btb_tag_of(b1_pc_q)) &&
          (ram_rdata[way].slot >= btb_slot_of(b1_pc_q));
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
            && ((ram_rdata[other].slot < ram_rdata[way].slot)
                || ((ram_rdata[other].slot == ram_rdata[way].slot) && (other < way)))) begin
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
        first_entry = ram_rdata[way];
        first_way   = BTB_WAY_W'(way);
      end
      if (way_second[way]) begin
        second_entry = ram_rdata[way];
        second_way   = BTB_WAY_W'(way);
      end
    end
    first_valid  = (way_first != '0);
    second_valid = (way_second != '0);
  end

  // ==========================================================================
  // B1: BLOCK HISTORY, PHT READ AND TARGETS
  // ==========================================================================
  logic       [  GHIST_W-1:0] b1_hist;
  logic       [  GHIST_W-1:0] b2_guess_hist_q;
  vaddr_t                     ras_top_addr;
  logic       [RAS_PTR_W-1:0] ras_top;
  logic       [RAS_PTR_W-1:0] ras_alloc;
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
  assign b1_hist = b2_valid_q ? b2_guess_hist_q : ghist_q;

  enc_bpu_pht u_pht (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .walk_i     (walk_active_q),
    .walk_idx_i (walk_set_q),
    .read_i     (b1_valid_q),
    .read_pc_i  (b1_pc_q),
    .read_hist_i(b1_hist),
    .entry_o    (pht_entry),
    .tag_o      (pht_tag),
    .train_i    (isu_bpu_train_i)
  );

  enc_bpu_ctb u_ctb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .walk_i     (walk_active_q),
    .walk_idx_i (walk_set_q[CTB_IDX_W-1:0]),
    .read_i     (b1_valid_q),
    .read_pc_i  (b1_pc_q),
    .read_hist_i(b1_hist),
    .entry_o    (ctb_entry),
    .tag_o      (ctb_tag),
    .train_i    (isu_bpu_train_i)
  );

  enc_bpu_sdt u_sdt (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .walk_i        (walk_active_q),
    .walk_row_i    (walk_set_q[SDT_ROW_IDX_W-1:0]),
    .search_read_i (b1_valid_q),
    .search_pc_i   (b1_pc_q),
    .update_pc_i   (sdt_update_pc),
    .row_o         (sdt_row),
    .update_i      (sdt_update),
    .update_taken_i(sdt_update_taken)
  );

  // Every halfword of the block the BTB holds, reported or not, is no surprise
  always_comb begin
    btb_slots = '0;
    for (int way = 0; way < BTB_WAYS; way++) begin
      if (ram_rdata[way].valid && (ram_rdata[way].tag == btb_tag_of(b1_pc_q))) begin
        btb_slots[ram_rdata[way].slot] = 1'b1;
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

  assign first_target  = branch_target(first_entry, b1_pc_q, ras_top_addr);
  assign second_target = branch_target(second_entry, b1_pc_q, ras_top_addr);

  // ==========================================================================
  // B1: GUESS FROM THE BTB COUNTERS
  // ==========================================================================
  // B1 steers only for a first branch that is a jump or a strongly taken
  // conditional branch, since a PHT hit in B2 mostly overrides weak counters.
  // Calls and returns move the return stack in B2, which the search behind
  // them would read too early, so they are left to the B2 restart. The
  // steer is worked out per way to keep it short, because it ends at the
  // BTB address.
  logic [BTB_WAYS-1:0] steer_way;
  logic                guess_steer;
  logic [ GHIST_W-1:0] guess_hist;

  always_comb begin
    for (int way = 0; way < BTB_WAYS; way++) begin
      steer_way[way] = way_first[way] && !(ram_rdata[way].kind inside {BRK_CALL, BRK_RET})
                       && ((ram_rdata[way].kind != BRK_COND) || (ram_rdata[way].ctr == 2'b11));
    end
  end

  assign guess_steer  = (steer_way != '0);
  assign guess_target = {b1_pc_q[VADDR_W-1:BTB_TARGET_W+1], first_entry.target, 1'b0};
  assign b1_steer     = b1_live && guess_steer;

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
  /* verilator lint_off UNUSEDSIGNAL */  // valid, tag and target were used in B1
  btb_entry_t                         b2_first_q;
  btb_entry_t                         b2_second_q;
  /* verilator lint_on UNUSEDSIGNAL */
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
      b2_valid_q <= b1_live;
      if (b1_valid_q) begin
        b2_guess_steer_q <= guess_steer;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (b1_valid_q) begin
      b2_pc_q            <= b1_pc_q;
      b2_block_next_q    <= b1_pc_q[VADDR_W-1:BLOCK_OFF_W] + 1'b1;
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
      b2_ras_top_q       <= ras_top;
      b2_ras_alloc_q     <= ras_alloc;
      b2_ras_addr_q      <= ras_top_addr;
    end
  end

  // ==========================================================================
  // B2: DIRECTION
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

  assign pht_match = pht_entry.valid && (pht_entry.tag == pht_tag);
  assign first_taken = b2_first_valid_q && branch_taken(b2_first_q, pht_entry, pht_match);
  assign second_taken = branch_taken(b2_second_q, pht_entry, pht_match);
  assign use_second = b2_first_valid_q && !first_taken && b2_second_valid_q;
  assign b2_taken = first_taken || (use_second && second_taken);
  assign pred_entry = use_second ? b2_second_q : b2_first_q;
  assign pred_way = use_second ? b2_second_way_q : b2_first_way_q;
  assign b2_br_pc = {b2_pc_q[VADDR_W-1:BLOCK_OFF_W], pred_entry.slot, 1'b0};

  // A CTB hit replaces the BTB target of an indirect jump or call
  assign ctb_match = b2_first_valid_q && ctb_entry.valid && (ctb_entry.tag == ctb_tag)
                     && (ctb_entry.slot == pred_entry.slot)
                     && (pred_entry.kind inside {BRK_JALR, BRK_CALL});

  always_comb begin
    b2_target = use_second ? b2_second_target_q : b2_first_target_q;
    if (ctb_match) begin
      b2_target = {b2_pc_q[VADDR_W-1:BTB_TARGET_W+1], ctb_entry.target, 1'b0};
    end
  end

  // The search behind is right only if B2 takes the first branch where B1
  // steered, to the BTB's target, or takes nothing where B1 did not
  assign b2_restart = b2_valid_q
                      && ((b2_taken != b2_guess_steer_q)
                          || (b2_taken && (use_second
                                           || (ctb_match
                                               && (ctb_entry.target != pred_entry.target)))));

  // ==========================================================================
  // B2: FTQ ENTRY AND HISTORY
  // ==========================================================================
  ftq_entry_t                 b2_entry;
  logic       [  GHIST_W-1:0] ghist_before;
  logic       [  GHIST_W-1:0] ghist_after;
  logic       [FTQ_IDX_W-1:0] ftq_push_idx;
  logic                       ftq_push;

  // A second branch is only used after a not-taken conditional first one
  always_comb begin
    ghist_before = use_second ? {b2_hist_q[GHIST_W-2:0], 1'b0} : b2_hist_q;
    ghist_after  = ghist_before;
    if (b2_first_valid_q && (pred_entry.kind == BRK_COND)) begin
      ghist_after = {ghist_before[GHIST_W-2:0], b2_taken};
    end
  end

  // A taken block ends right after its branch. The next block number is
  // registered in B1 to keep the increment off the IFU's path.
  vaddr_t                 b2_block_end;
  logic   [BLOCK_OFF_W:0] b2_branch_end;
  vaddr_t                 b2_taken_end;

  assign b2_block_end = {b2_block_next_q, BLOCK_OFF_W'(0)};
  assign b2_next_pc = b2_taken ? b2_target : b2_block_end;
  assign b2_branch_end = {1'b0, b2_br_pc[BLOCK_OFF_W-1:0]}
                         + (pred_entry.rvc ? (BLOCK_OFF_W + 1)'(2) : (BLOCK_OFF_W + 1)'(4));
  assign b2_taken_end = {
    b2_branch_end[BLOCK_OFF_W] ? b2_block_next_q : b2_pc_q[VADDR_W-1:BLOCK_OFF_W],
    b2_branch_end[BLOCK_OFF_W-1:0]
  };

  always_comb begin
    b2_entry                      = '0;
    b2_entry.start_pc             = b2_pc_q;
    b2_entry.end_pc               = b2_taken ? b2_taken_end : b2_block_end;
    b2_entry.taken                = b2_taken;
    b2_entry.br_pc                = b2_first_valid_q ? b2_br_pc : '0;
    b2_entry.br_kind              = b2_first_valid_q ? pred_entry.kind : BRK_NONE;
    b2_entry.target               = b2_taken ? b2_target : b2_block_end;
    b2_entry.meta.ghist           = b2_hist_q;
    b2_entry.meta.cond_first      = use_second;
    b2_entry.meta.cond_first_slot = b2_first_q.slot;
    b2_entry.meta.btb_hit         = b2_first_valid_q;
    b2_entry.meta.btb_way         = pred_way;
    b2_entry.meta.btb_ctr         = pred_entry.ctr;
    b2_entry.meta.pht_hit         = pht_match;
    b2_entry.meta.pht_slot        = pht_entry.slot;
    b2_entry.meta.pht_ctr         = pht_entry.ctr;
    b2_entry.meta.ctb_hit         = ctb_match;
    b2_entry.meta.ras_ptr         = b2_ras_top_q;
    b2_entry.meta.ras_alloc       = b2_ras_alloc_q;
    b2_entry.meta.ras_top         = b2_ras_addr_q;
    b2_entry.ftq_idx              = ftq_push_idx;
    b2_entry.sdt_taken            = sdt_row & ~b2_btb_slots_q;
  end

  assign ftq_push = b2_valid_q && !redirect_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ghist_q      <= '0;
      ghist_arch_q <= '0;
    end else begin
      if (redirect_valid) begin
        ghist_q <= redirect_ghist;
      end else if (ftq_push) begin
        ghist_q <= ghist_after;
      end
      if (isu_bpu_train_i.valid && (isu_bpu_train_i.kind == BRK_COND)) begin
        ghist_arch_q <=
            ghist_repair(isu_bpu_train_i.meta, isu_bpu_train_i.pc, BRK_COND, isu_bpu_train_i.taken);
      end
    end
  end

  enc_bpu_ftq u_ftq (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (redirect_valid),
    .push_i      (ftq_push),
    .push_entry_i(b2_entry),
    .push_idx_o  (ftq_push_idx),
    .count_o     (ftq_count),
    .valid_o     (bpu_ifu_ftq_valid_o),
    .entry_o     (bpu_ifu_ftq_o),
    .ready_i     (ifu_bpu_ftq_ready_i)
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
    if (redirect_valid) begin
      ras_push      = redirect_repair && (redirect_kind == BRK_CALL);
      ras_pop       = redirect_repair && (redirect_kind == BRK_RET);
      ras_push_addr = return_addr(redirect_br_pc, redirect_rvc);
    end
  end

  enc_bpu_ras u_ras (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .top_addr_o    (ras_top_addr),
    .top_o         (ras_top),
    .alloc_o       (ras_alloc),
    .push_i        (ras_push),
    .pop_i         (ras_pop),
    .push_addr_i   (ras_push_addr),
    .repair_i      (redirect_repair),
    .repair_top_i  (redirect_meta.ras_ptr),
    .repair_alloc_i(redirect_meta.ras_alloc),
    .repair_addr_i (redirect_meta.ras_top)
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

  assign bpu_ifu_prefetch_o.valid = prefetch_valid_q;
  assign bpu_ifu_prefetch_o.addr  = prefetch_addr_q;

endmodule

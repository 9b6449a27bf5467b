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
  logic                 redirect_valid;
  vaddr_t               redirect_pc;
  logic                 redirect_stop;
  logic   [GHIST_W-1:0] redirect_ghist;
  logic   [GHIST_W-1:0] ghist_q;
  logic   [GHIST_W-1:0] ghist_arch_q;

  // A GCT flush removes everything, a mispredict everything younger than a
  // dispatched branch, and a decode redirect only undispatched work
  always_comb begin
    redirect_valid = gct_flush_i.valid || fxu_redirect_i.valid || idu_redirect_i.valid;
    redirect_pc    = idu_redirect_i.pc;
    redirect_stop  = 1'b0;
    redirect_ghist = idu_redirect_i.meta.ghist;
    if (idu_redirect_i.br_kind == BRK_COND) begin
      redirect_ghist = {idu_redirect_i.meta.ghist[GHIST_W-2:0], idu_redirect_i.taken};
    end
    if (gct_flush_i.valid) begin
      redirect_pc    = gct_flush_i.pc;
      redirect_ghist = ghist_arch_q;
    end else if (fxu_redirect_i.valid) begin
      redirect_pc    = fxu_redirect_i.target;
      redirect_ghist = fxu_redirect_i.meta.ghist;
      if (fxu_redirect_i.br_kind == BRK_COND) begin
        redirect_ghist = {fxu_redirect_i.meta.ghist[GHIST_W-2:0], fxu_redirect_i.taken};
      end
    end else begin
      redirect_stop = idu_redirect_i.stop;
    end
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
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .train_i       (isu_bpu_train_i),
      .idu_redirect_i(idu_redirect_i),
      .read_req_o    (update_read_req),
      .read_set_o    (update_read_set),
      .read_grant_i  (update_read_grant),
      .read_data_i   (ram_rdata),
      .write_req_o   (update_write_req),
      .write_o       (update_write),
      .write_grant_i (update_write_grant)
  );

  // ==========================================================================
  // B0: SEARCH ADDRESS
  // ==========================================================================
  vaddr_t               search_pc_q;
  logic                 search_stop_q;
  logic                 b1_valid_q;
  vaddr_t               b1_pc_q;
  logic                 b2_valid_q;
  logic                 b2_taken_q;
  vaddr_t               b2_target_q;
  logic   [FTQ_IDX_W:0] ftq_count;
  logic                 ftq_room;
  logic                 b2_restart;

  // A search goes out only when its FTQ entry is certain to find room
  assign ftq_room = (ftq_count + (FTQ_IDX_W + 1)'(b1_valid_q) + (FTQ_IDX_W + 1)'(b2_valid_q))
                    < (FTQ_IDX_W + 1)'(FTQ_DEPTH);

  assign b2_restart = b2_valid_q && b2_taken_q;
  assign redirect_search = redirect_valid && !redirect_stop;
  assign search_addr = redirect_valid ? redirect_pc : search_pc_q;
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
        search_pc_q <= b2_target_q;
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
  // B1: PREDICTION
  // ==========================================================================
  logic                       first_taken;
  logic                       use_second;
  /* verilator lint_off UNUSEDSIGNAL */  // valid and tag were used by the compare
  btb_entry_t                 pred_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [BTB_WAY_W-1:0] pred_way;
  logic                       pred_taken;
  logic                       shift_first;
  logic                       shift_second;

  // The first branch, if predicted not taken, hands the block to the second
  assign first_taken  = first_valid && btb_taken(first_entry);
  assign use_second   = first_valid && !first_taken && second_valid;
  assign pred_entry   = use_second ? second_entry : first_entry;
  assign pred_way     = use_second ? second_way : first_way;
  assign pred_taken   = first_taken || (use_second && btb_taken(second_entry));
  assign shift_first  = first_valid && (first_entry.kind == BRK_COND);
  assign shift_second = use_second && (second_entry.kind == BRK_COND);

  logic                             b2_has_branch_q;
  vaddr_t                           b2_pc_q;
  vaddr_t                           b2_br_pc_q;
  br_kind_e                         b2_kind_q;
  logic     [        BTB_WAY_W-1:0] b2_way_q;
  logic     [                  1:0] b2_ctr_q;
  logic                             b2_shift_first_q;
  logic                             b2_shift_second_q;
  logic                             b2_use_second_q;
  logic     [VADDR_W-1:BLOCK_OFF_W] b2_block_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b2_valid_q <= 1'b0;
      b2_taken_q <= 1'b0;
    end else begin
      b2_valid_q <= b1_valid_q && !redirect_valid && !b2_restart;
      b2_taken_q <= pred_taken;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b1_valid_q) begin
      b2_pc_q           <= b1_pc_q;
      b2_block_next_q   <= b1_pc_q[VADDR_W-1:BLOCK_OFF_W] + 1'b1;
      b2_has_branch_q   <= first_valid;
      b2_br_pc_q        <= {b1_pc_q[VADDR_W-1:BLOCK_OFF_W], pred_entry.slot, 1'b0};
      b2_kind_q         <= pred_entry.kind;
      b2_target_q       <= {b1_pc_q[VADDR_W-1:BTB_TARGET_W+1], pred_entry.target, 1'b0};
      b2_way_q          <= pred_way;
      b2_ctr_q          <= pred_entry.ctr;
      b2_shift_first_q  <= shift_first;
      b2_shift_second_q <= shift_second;
      b2_use_second_q   <= use_second;
    end
  end

  // ==========================================================================
  // B2: FTQ ENTRY AND HISTORY
  // ==========================================================================
  ftq_entry_t                 b2_entry;
  logic       [  GHIST_W-1:0] ghist_before;
  logic       [  GHIST_W-1:0] ghist_after;
  logic       [FTQ_IDX_W-1:0] ftq_push_idx;
  logic                       ftq_push;

  always_comb begin
    ghist_before = ghist_q;
    if (b2_use_second_q && b2_shift_first_q) begin
      ghist_before = {ghist_q[GHIST_W-2:0], 1'b0};
    end
    ghist_after = ghist_before;
    if (b2_use_second_q ? b2_shift_second_q : b2_shift_first_q) begin
      ghist_after = {ghist_before[GHIST_W-2:0], b2_taken_q};
    end
  end

  // The BTB holds no instruction length, so a taken block is cut four bytes
  // past the branch and the IFU trims it from the fetched bytes. The next
  // block number is registered in B1 to keep the increment off the IFU's path.
  vaddr_t                 b2_block_end;
  logic   [BLOCK_OFF_W:0] b2_branch_end;
  vaddr_t                 b2_taken_end;

  assign b2_block_end = {b2_block_next_q, BLOCK_OFF_W'(0)};
  assign b2_branch_end = {1'b0, b2_br_pc_q[BLOCK_OFF_W-1:0]} + (BLOCK_OFF_W + 1)'(4);
  assign b2_taken_end = {
    b2_branch_end[BLOCK_OFF_W] ? b2_block_next_q : b2_pc_q[VADDR_W-1:BLOCK_OFF_W],
    b2_branch_end[BLOCK_OFF_W-1:0]
  };

  always_comb begin
    b2_entry              = '0;
    b2_entry.start_pc     = b2_pc_q;
    b2_entry.end_pc       = b2_taken_q ? b2_taken_end : b2_block_end;
    b2_entry.taken        = b2_taken_q;
    b2_entry.br_pc        = b2_has_branch_q ? b2_br_pc_q : '0;
    b2_entry.br_kind      = b2_has_branch_q ? b2_kind_q : BRK_NONE;
    b2_entry.target       = b2_taken_q ? b2_target_q : b2_block_end;
    b2_entry.meta.ghist   = ghist_before;
    b2_entry.meta.btb_hit = b2_has_branch_q;
    b2_entry.meta.btb_way = b2_way_q;
    b2_entry.meta.btb_ctr = b2_ctr_q;
    b2_entry.ftq_idx      = ftq_push_idx;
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
        ghist_arch_q <= {isu_bpu_train_i.meta.ghist[GHIST_W-2:0], isu_bpu_train_i.taken};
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
  // PREFETCH
  // ==========================================================================
  // Prefetch hints wait for the IFU's tag probe, so none are sent yet
  assign bpu_ifu_prefetch_o = '0;

endmodule

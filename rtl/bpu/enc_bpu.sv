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
  logic     [GHIST_W-1:0] ghist;
  logic     [GHIST_W-1:0] ghist_arch;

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
    redirect_ghist = gct_flush_i.valid ? ghist_arch :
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
  // B1: TAG COMPARE, TABLE READS AND GUESS
  // ==========================================================================
  logic                               guess_steer;
  pht_entry_t                         pht_entry;
  pht_tag_t                           pht_tag;
  ctb_entry_t                         ctb_entry;
  ctb_tag_t                           ctb_tag;
  logic       [        SDT_ROW_W-1:0] sdt_row;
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
  vaddr_t                             ras_top_addr;
  logic       [        RAS_PTR_W-1:0] ras_top;
  logic       [        RAS_PTR_W-1:0] ras_alloc;

  enc_bpu_b1 u_b1 (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .walk_i            (walk_active_q),
    .walk_set_i        (walk_set_q),
    .valid_i           (b1_valid_q),
    .pc_i              (b1_pc_q),
    .live_i            (b1_live),
    .rdata_i           (ram_rdata),
    .ghist_i           (ghist),
    .ras_top_addr_i    (ras_top_addr),
    .ras_top_i         (ras_top),
    .ras_alloc_i       (ras_alloc),
    .train_i           (isu_bpu_train_i),
    .sdt_update_i      (sdt_update),
    .sdt_update_pc_i   (sdt_update_pc),
    .sdt_update_taken_i(sdt_update_taken),
    .guess_steer_o     (guess_steer),
    .guess_target_o    (guess_target),
    .pht_entry_o       (pht_entry),
    .pht_tag_o         (pht_tag),
    .ctb_entry_o       (ctb_entry),
    .ctb_tag_o         (ctb_tag),
    .sdt_row_o         (sdt_row),
    .b2_valid_o        (b2_valid_q),
    .b2_first_o        (b2_first_q),
    .b2_second_o       (b2_second_q),
    .b2_first_valid_o  (b2_first_valid_q),
    .b2_second_valid_o (b2_second_valid_q),
    .b2_first_way_o    (b2_first_way_q),
    .b2_second_way_o   (b2_second_way_q),
    .b2_first_target_o (b2_first_target_q),
    .b2_second_target_o(b2_second_target_q),
    .b2_pc_o           (b2_pc_q),
    .b2_block_next_o   (b2_block_next_q),
    .b2_hist_o         (b2_hist_q),
    .b2_guess_steer_o  (b2_guess_steer_q),
    .b2_btb_slots_o    (b2_btb_slots_q),
    .b2_ras_top_o      (b2_ras_top_q),
    .b2_ras_alloc_o    (b2_ras_alloc_q),
    .b2_ras_addr_o     (b2_ras_addr_q)
  );

  assign b1_steer = b1_live && guess_steer;

  // ==========================================================================
  // B2: DIRECTION, FTQ, HISTORY AND RETURN STACK
  // ==========================================================================
  enc_bpu_b2 u_b2 (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .valid_i           (b2_valid_q),
    .first_i           (b2_first_q),
    .second_i          (b2_second_q),
    .first_valid_i     (b2_first_valid_q),
    .second_valid_i    (b2_second_valid_q),
    .first_way_i       (b2_first_way_q),
    .second_way_i      (b2_second_way_q),
    .first_target_i    (b2_first_target_q),
    .second_target_i   (b2_second_target_q),
    .pc_i              (b2_pc_q),
    .block_next_i      (b2_block_next_q),
    .hist_i            (b2_hist_q),
    .guess_steer_i     (b2_guess_steer_q),
    .btb_slots_i       (b2_btb_slots_q),
    .search_ras_top_i  (b2_ras_top_q),
    .search_ras_alloc_i(b2_ras_alloc_q),
    .search_ras_addr_i (b2_ras_addr_q),
    .pht_entry_i       (pht_entry),
    .pht_tag_i         (pht_tag),
    .ctb_entry_i       (ctb_entry),
    .ctb_tag_i         (ctb_tag),
    .sdt_row_i         (sdt_row),
    .redirect_valid_i  (redirect_valid),
    .redirect_repair_i (redirect_repair),
    .redirect_ghist_i  (redirect_ghist),
    .redirect_kind_i   (redirect_kind),
    .redirect_br_pc_i  (redirect_br_pc),
    .redirect_rvc_i    (redirect_rvc),
    .redirect_meta_i   (redirect_meta),
    .train_i           (isu_bpu_train_i),
    .restart_o         (b2_restart),
    .next_pc_o         (b2_next_pc),
    .ghist_o           (ghist),
    .ghist_arch_o      (ghist_arch),
    .ras_top_addr_o    (ras_top_addr),
    .ras_top_o         (ras_top),
    .ras_alloc_o       (ras_alloc),
    .ftq_count_o       (ftq_count),
    .ftq_o             (bpu_ifu_ftq_o),
    .ftq_valid_o       (bpu_ifu_ftq_valid_o),
    .ftq_ready_i       (ifu_bpu_ftq_ready_i),
    .prefetch_o        (bpu_ifu_prefetch_o)
  );

endmodule

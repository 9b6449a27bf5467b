// Load-store unit: two load-store pipes, load queue, store queue and dependence predictor.
module enc_lsu
  import enc_pkg::*;
  import enc_lsu_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,

  // BROADCASTS
  // verilator lint_off UNUSEDSIGNAL
  // Only the load-store mode and hstatus.SPVP are read
  input  csr_state_t                        gct_csr_i,
  // verilator lint_on UNUSEDSIGNAL
  input  gct_tag_t                          gct_head_i,
  input  flush_t                            gct_flush_i,
  input  redirect_t                         fxu_redirect_i,
  input  complete_t                         gct_complete_i,

  // DISPATCH
  // verilator lint_off UNUSEDSIGNAL
  // Dispatch is only counted here; the entries fill from the renamed group
  input  disp_group_t                       idu_dispatch_i,
  // verilator lint_on UNUSEDSIGNAL
  input  ren_group_t                        map_rename_i,
  output logic [LSQ_IDX_W:0]                lsu_idu_lq_free_o,
  output logic [LSQ_IDX_W:0]                lsu_idu_sq_free_o,
  output lsq_id_t                           lsu_map_lq_tail_o,
  output lsq_id_t                           lsu_map_sq_tail_o,

  // ISSUE, OPERANDS AND RESULTS
  input  issue_t   [NUM_LS_PIPES-1:0]       isu_ls_issue_i,
  input  logic     [NUM_LS_PIPES-1:0]       isu_ls_kill_i,
  input  xlen_t    [NUM_LS_PIPES-1:0]       fxu_lsu_base_i,
  input  std_t     [NUM_FX_PIPES-1:0]       fxu_lsu_std_i,
  input  std_t                              fpu_lsu_std_i,
  output recycle_t [NUM_LS_PIPES-1:0]       lsu_isu_recycle_o,
  output logic     [NUM_LS_PIPES-1:0]       lsu_isu_reject_o,
  output wb_t      [NUM_LS_PIPES-1:0]       lsu_wb_o,
  output finish_t  [NUM_LS_PIPES-1:0]       lsu_gct_finish_o,
  output order_flush_t                      lsu_gct_order_o,
  output logic                              lsu_gct_sq_empty_o,
  output logic                              lsu_gct_side_effect_o,

  // MMU
  output tlb_req_t  [NUM_LS_PIPES-1:0]      lsu_mmu_req_o,
  input  tlb_resp_t [NUM_LS_PIPES-1:0]      mmu_lsu_resp_i,
  input  logic                              mmu_lsu_fill_i,
  input  walk_req_t                         mmu_lsu_walk_req_i,
  output logic                              lsu_mmu_walk_ready_o,
  output walk_resp_t                        lsu_mmu_walk_resp_o,

  // D-CACHE
  output dc_req_a0_t    [NUM_LS_PIPES-1:0]  lsu_dcu_req_o,
  output dc_tag_a2_t    [NUM_LS_PIPES-1:0]  lsu_dcu_tag_o,
  input  dc_resp_a2_t   [NUM_LS_PIPES-1:0]  dcu_lsu_resp_i,
  output dc_miss_req_t  [NUM_LS_PIPES-1:0]  lsu_dcu_miss_o,
  input  dc_miss_resp_t [NUM_LS_PIPES-1:0]  dcu_lsu_miss_i,
  input  line_event_t                       dcu_lsu_event_i,
  output drain_t                            lsu_dcu_drain_o,
  input  logic                              dcu_lsu_drain_ready_i,
  output own_req_t                          lsu_dcu_own_o,
  input  logic                              dcu_lsu_own_ready_i,
  output io_req_t                           lsu_dcu_io_o,
  input  logic                              dcu_lsu_io_ready_i,
  input  io_resp_t                          dcu_lsu_io_resp_i,
  output atomic_req_t                       lsu_dcu_atomic_o,
  input  logic                              dcu_lsu_atomic_ready_i,
  input  atomic_resp_t                      dcu_lsu_atomic_resp_i
);

  // ==========================================================================
  // ALLOCATION COUNTS
  // ==========================================================================
  logic [1:0] dispatch_loads;
  logic [1:0] dispatch_stores;

  always_comb begin
    dispatch_loads  = '0;
    dispatch_stores = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (idu_dispatch_i.uop[s].valid && (idu_dispatch_i.uop[s].fu == FU_LD)) begin
        dispatch_loads = dispatch_loads + 1'b1;
      end
      if (idu_dispatch_i.uop[s].valid && (idu_dispatch_i.uop[s].fu == FU_STA)) begin
        dispatch_stores = dispatch_stores + 1'b1;
      end
    end
  end

  // A group of one instruction may send an I/O access
  logic [SLOTS-1:0] rename_first;
  logic             rename_alone;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      rename_first[s] = map_rename_i.uop[s].uop.valid && map_rename_i.uop[s].uop.first;
    end
  end

  assign rename_alone = $onehot(rename_first);

  // ==========================================================================
  // DEPENDENCE PREDICTOR
  // ==========================================================================
  logic [SLOTS-1:0][DEP_INDEX_W-1:0] dep_index;
  logic [SLOTS-1:0]                  dep_flagged;
  logic [NUM_LS_PIPES-1:0]           pipe_train;
  logic [NUM_LS_PIPES-1:0][DEP_INDEX_W-1:0] pipe_train_index;
  logic                              train;
  logic [DEP_INDEX_W-1:0]            train_index;

  // Load PC index from the group start and the slot offset, both even
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      dep_index[s] = map_rename_i.start_pc[DEP_INDEX_W:1]
                     + DEP_INDEX_W'(map_rename_i.uop[s].uop.pc_offset[3:1]);
    end
  end

  assign train       = |pipe_train;
  assign train_index = pipe_train[0] ? pipe_train_index[0] : pipe_train_index[1];

  enc_lsu_dep u_dep (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .lookup_index_i   (dep_index),
    .lookup_flagged_o (dep_flagged),
    .train_i          (train),
    .train_index_i    (train_index)
  );

  // ==========================================================================
  // ACCESS CONTEXT
  // ==========================================================================
  acc_ctx_t ls_ctx;
  acc_ctx_t hyp_ctx;

  assign ls_ctx  = '{virt: gct_csr_i.ls_virt, priv: gct_csr_i.ls_priv, hlvx: 1'b0};
  assign hyp_ctx = '{virt: 1'b1, priv: gct_csr_i.spvp ? PRIV_S : PRIV_U, hlvx: 1'b0};

  // ==========================================================================
  // PIPES
  // ==========================================================================
  ls_op_t     [NUM_LS_PIPES-1:0]                 lq_recycle_op;
  vaddr_t     [NUM_LS_PIPES-1:0]                 lq_recycle_vaddr;
  logic       [NUM_LS_PIPES-1:0][SETPRED_HASH_W-1:0] lq_recycle_hash;
  recycle_t   [NUM_LS_PIPES-1:0]                 lq_recycle;
  ls_op_t     [NUM_LS_PIPES-1:0]                 recycle_op;
  vaddr_t     [NUM_LS_PIPES-1:0]                 recycle_vaddr;
  logic       [NUM_LS_PIPES-1:0][SETPRED_HASH_W-1:0] recycle_hash;
  recycle_t   [NUM_LS_PIPES-1:0]                 head_isu_recycle;
  ls_op_t     [NUM_LS_PIPES-1:0]                 pipe_op;
  vaddr_t     [NUM_LS_PIPES-1:0]                 pipe_vaddr;
  logic       [NUM_LS_PIPES-1:0][SETPRED_HASH_W-1:0] pipe_hash;
  way_hint_t  [NUM_LS_PIPES-1:0]                 pipe_way;
  walk_outcome_t [NUM_LS_PIPES-1:0]              walk_outcome;
  lq_vec_t                                       lq_alone;
  sq_vec_t                                       sq_alone;
  head_entry_t                                   lq_head_entry;
  head_entry_t                                   sq_head_entry;
  logic                                          sq_drained;
  recycle_t                                      head_recycle;
  logic                                          head_lq_hold;
  ls_op_t                                        head_recycle_op;
  vaddr_t                                        head_recycle_vaddr;
  xlen_t                                         head_result;
  exc_t                                          head_exc;
  sta_retry_t [NUM_LS_PIPES-1:0]                 sta_retry;
  logic       [NUM_LS_PIPES-1:0]                 sta_retry_room;
  addr_rec_t  [NUM_LS_PIPES-1:0]                 lq_addr;
  addr_rec_t  [NUM_LS_PIPES-1:0]                 sq_addr;
  page_rec_t  [NUM_LS_PIPES-1:0]                 lq_page;
  page_rec_t  [NUM_LS_PIPES-1:0]                 sq_page;
  outcome_t   [NUM_LS_PIPES-1:0]                 outcome;
  lq_vec_t                                       lq_flagged;
  logic       [NUM_LS_PIPES-1:0]                 fwd_req;
  lsq_id_t    [NUM_LS_PIPES-1:0]                 fwd_sq_id;
  logic       [NUM_LS_PIPES-1:0][DW_ADDR_W-1:0]  fwd_dw;
  byte_mask_t [NUM_LS_PIPES-1:0]                 fwd_mask;
  sq_vec_t    [NUM_LS_PIPES-1:0][DW_BYTES-1:0]   fwd_cand;
  sq_vec_t    [NUM_LS_PIPES-1:0][DW_BYTES-1:0]   fwd_cand_a2;
  lsq_id_t    [NUM_LS_PIPES-1:0]                 fwd_sq_id_a2;
  logic       [NUM_LS_PIPES-1:0][PPN_W-1:0]      fwd_ppn;
  fwd_t       [NUM_LS_PIPES-1:0]                 fwd;
  lsq_id_t                                       sq_noaddr_id;
  lsq_id_t                                       lq_head;
  lsq_id_t                                       sq_head;
  sq_vec_t                                       sq_data_valid;
  logic       [NUM_LS_PIPES-1:0]                 sq_head_lost;
  lq_search_t [NUM_LS_PIPES-1:0]                 sta_search;
  lq_hit_t    [NUM_LS_PIPES-1:0]                 sta_hit;
  logic       [NUM_LS_PIPES-1:0]                 sta_cancel;
  lq_search_t [NUM_LS_PIPES-1:0]                 load_search;
  lq_hit_t    [NUM_LS_PIPES-1:0]                 load_hit;
  order_flush_t [NUM_LS_PIPES-1:0]               pipe_order;
  finish_t    [NUM_LS_PIPES-1:0]                 pipe_finish;
  logic       [NUM_LS_PIPES-1:0]                 pipe_finish_free;
  logic       [NUM_LS_PIPES-1:0]                 fault_bus;
  sta_own_t   [NUM_LS_PIPES-1:0]                 sta_own;
  finish_t                                       sq_fault;
  logic                                          sq_fault_taken;
  sq_replay_t                                    sq_replay;

  for (genvar p = 0; p < NUM_LS_PIPES; p++) begin : g_pipe
    enc_lsu_pipe u_pipe (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .gct_flush_i      (gct_flush_i),
      .fxu_redirect_i   (fxu_redirect_i),
      .issue_i          (isu_ls_issue_i[p]),
      .kill_i           (isu_ls_kill_i[p]),
      .base_i           (fxu_lsu_base_i[p]),
      .ls_ctx_i         (ls_ctx),
      .hyp_ctx_i        (hyp_ctx),
      .recycle_op_i     (pipe_op[p]),
      .recycle_vaddr_i  (pipe_vaddr[p]),
      .recycle_hash_i   (pipe_hash[p]),
      .recycle_way_i    (pipe_way[p]),
      .mmu_req_o        (lsu_mmu_req_o[p]),
      .mmu_resp_i       (mmu_lsu_resp_i[p]),
      .mmu_fill_i       (mmu_lsu_fill_i),
      .dcu_req_o        (lsu_dcu_req_o[p]),
      .dcu_tag_o        (lsu_dcu_tag_o[p]),
      .dcu_resp_i       (dcu_lsu_resp_i[p]),
      .dcu_miss_o       (lsu_dcu_miss_o[p]),
      .dcu_miss_i       (dcu_lsu_miss_i[p]),
      .dcu_event_i      (dcu_lsu_event_i),
      .lq_addr_o        (lq_addr[p]),
      .sq_addr_o        (sq_addr[p]),
      .lq_page_o        (lq_page[p]),
      .sq_page_o        (sq_page[p]),
      .outcome_o        (outcome[p]),
      .walk_outcome_o   (walk_outcome[p]),
      .sta_retry_room_i (sta_retry_room[p]),
      .sta_retry_o      (sta_retry[p]),
      .sta_own_o        (sta_own[p]),
      .lq_flagged_i     (lq_flagged),
      .lq_alone_i       (lq_alone),
      .sq_alone_i       (sq_alone),
      .sq_replay_i      (sq_replay),
      .fwd_req_o        (fwd_req[p]),
      .fwd_sq_id_o      (fwd_sq_id[p]),
      .fwd_dw_o         (fwd_dw[p]),
      .fwd_mask_o       (fwd_mask[p]),
      .fwd_cand_i       (fwd_cand[p]),
      .fwd_cand_a2_o    (fwd_cand_a2[p]),
      .fwd_sq_id_a2_o   (fwd_sq_id_a2[p]),
      .fwd_ppn_o        (fwd_ppn[p]),
      .fwd_i            (fwd[p]),
      .sq_noaddr_id_i   (sq_noaddr_id),
      .lq_head_i        (lq_head),
      .sq_head_i        (sq_head),
      .sta_search_o     (sta_search[p]),
      .sta_hit_i        (sta_hit[p]),
      .sta_cancel_i     (sta_cancel[p]),
      .load_search_o    (load_search[p]),
      .load_hit_i       (load_hit[p]),
      .head_result_i    (head_result),
      .head_exc_i       (head_exc),
      .head_lost_i      (sq_head_lost[p]),
      .wb_o             (lsu_wb_o[p]),
      .finish_o         (pipe_finish[p]),
      .finish_free_o    (pipe_finish_free[p]),
      .reject_o         (lsu_isu_reject_o[p]),
      .order_o          (pipe_order[p]),
      .train_o          (pipe_train[p]),
      .train_index_o    (pipe_train_index[p])
    );
  end

  // ==========================================================================
  // PTE READS OF THE WALKERS
  // ==========================================================================
  // A PTE read takes LS1 the way a recycled load does. The LQ picks nothing
  // for LS1 in the cycle the read claims it, and the ISU wakes nothing for
  // it.
  localparam int unsigned WALK_PIPE = NUM_LS_PIPES - 1;

  logic                            walk_claim;
  logic                            walk_is;
  ls_op_t                          walk_op;
  vaddr_t                          walk_vaddr;
  logic [SETPRED_HASH_W-1:0]       walk_hash;
  way_hint_t                       walk_way;

  enc_lsu_walk u_walk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .mmu_lsu_walk_req_i   (mmu_lsu_walk_req_i),
    .lsu_mmu_walk_ready_o (lsu_mmu_walk_ready_o),
    .lsu_mmu_walk_resp_o  (lsu_mmu_walk_resp_o),
    .claim_o              (walk_claim),
    .is_o                 (walk_is),
    .op_o                 (walk_op),
    .vaddr_o              (walk_vaddr),
    .hash_o               (walk_hash),
    .way_o                (walk_way),
    .outcome_i            (walk_outcome),
    .dcu_event_i          (dcu_lsu_event_i)
  );

  // STAs that missed the DTLB take LS1 the same way when no PTE read does
  logic                      sta_claim;
  logic                      sta_is;
  ls_op_t                    sta_op;
  vaddr_t                    sta_vaddr;
  logic [SETPRED_HASH_W-1:0] sta_hash;

  enc_lsu_sta_retry u_sta_retry (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .gct_flush_i    (gct_flush_i),
    .fxu_redirect_i (fxu_redirect_i),
    .sq_head_i      (sq_head),
    .sta_retry_i    (sta_retry),
    .room_o         (sta_retry_room),
    .mmu_fill_i     (mmu_lsu_fill_i),
    .walk_claim_i   (walk_claim),
    .claim_o        (sta_claim),
    .is_o           (sta_is),
    .op_o           (sta_op),
    .vaddr_o        (sta_vaddr),
    .hash_o         (sta_hash)
  );

  always_comb begin
    lsu_isu_recycle_o = head_isu_recycle;
    pipe_op           = recycle_op;
    pipe_vaddr        = recycle_vaddr;
    pipe_hash         = recycle_hash;
    pipe_way          = '0;
    if (walk_is || sta_is) begin
      lsu_isu_recycle_o[WALK_PIPE]       = '0;
      lsu_isu_recycle_o[WALK_PIPE].valid = 1'b1;
    end
    if (walk_op.valid) begin
      pipe_op[WALK_PIPE]    = walk_op;
      pipe_vaddr[WALK_PIPE] = walk_vaddr;
      pipe_hash[WALK_PIPE]  = walk_hash;
      pipe_way[WALK_PIPE]   = walk_way;
    end else if (sta_op.valid) begin
      pipe_op[WALK_PIPE]    = sta_op;
      pipe_vaddr[WALK_PIPE] = sta_vaddr;
      pipe_hash[WALK_PIPE]  = sta_hash;
    end
  end

  // ==========================================================================
  // LOAD QUEUE
  // ==========================================================================
  enc_lsu_lq u_lq (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .gct_flush_i      (gct_flush_i),
    .fxu_redirect_i   (fxu_redirect_i),
    .gct_complete_i   (gct_complete_i),
    .alloc_i          (idu_dispatch_i.valid),
    .alloc_count_i    (dispatch_loads),
    .map_rename_i     (map_rename_i),
    .dep_flagged_i    (dep_flagged),
    .rename_alone_i   (rename_alone),
    .dep_index_i      (dep_index),
    .lq_free_o        (lsu_idu_lq_free_o),
    .lq_tail_o        (lsu_map_lq_tail_o),
    .addr_i           (lq_addr),
    .page_i           (lq_page),
    .outcome_i        (outcome),
    .sta_search_i     (sta_search),
    .sta_hit_o        (sta_hit),
    .sta_cancel_o     (sta_cancel),
    .load_search_i    (load_search),
    .load_hit_o       (load_hit),
    .dcu_event_i      (dcu_lsu_event_i),
    .mmu_fill_i       (mmu_lsu_fill_i),
    .walk_claim_i     (walk_claim || sta_claim),
    .sq_data_valid_i  (sq_data_valid),
    .sq_noaddr_id_i   (sq_noaddr_id),
    .sq_head_i        (sq_head),
    .flagged_o        (lq_flagged),
    .alone_o          (lq_alone),
    .lq_head_o        (lq_head),
    .head_entry_o     (lq_head_entry),
    .hold_i           (head_lq_hold),
    .recycle_o        (lq_recycle),
    .recycle_op_o     (lq_recycle_op),
    .recycle_vaddr_o  (lq_recycle_vaddr),
    .recycle_hash_o   (lq_recycle_hash)
  );

  // ==========================================================================
  // STORE QUEUE
  // ==========================================================================
  std_t [NUM_FX_PIPES:0] std_all;

  assign std_all = {fpu_lsu_std_i, fxu_lsu_std_i};

  enc_lsu_sq u_sq (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .gct_flush_i      (gct_flush_i),
    .fxu_redirect_i   (fxu_redirect_i),
    .gct_complete_i   (gct_complete_i),
    .alloc_i          (idu_dispatch_i.valid),
    .alloc_count_i    (dispatch_stores),
    .map_rename_i     (map_rename_i),
    .rename_alone_i   (rename_alone),
    .sq_free_o        (lsu_idu_sq_free_o),
    .sq_tail_o        (lsu_map_sq_tail_o),
    .sq_empty_o       (lsu_gct_sq_empty_o),
    .addr_i           (sq_addr),
    .page_i           (sq_page),
    .std_i            (std_all),
    .dcu_event_i      (dcu_lsu_event_i),
    .sta_own_i        (sta_own),
    .fwd_req_i        (fwd_req),
    .fwd_sq_id_i      (fwd_sq_id),
    .fwd_dw_i         (fwd_dw),
    .fwd_mask_i       (fwd_mask),
    .fwd_cand_o       (fwd_cand),
    .fwd_cand_a2_i    (fwd_cand_a2),
    .fwd_sq_id_a2_i   (fwd_sq_id_a2),
    .fwd_ppn_i        (fwd_ppn),
    .fwd_o            (fwd),
    .noaddr_id_o      (sq_noaddr_id),
    .data_valid_o     (sq_data_valid),
    .sq_head_o        (sq_head),
    .alone_o          (sq_alone),
    .head_entry_o     (sq_head_entry),
    .head_lost_o      (sq_head_lost),
    .drained_o        (sq_drained),
    .drain_o          (lsu_dcu_drain_o),
    .drain_ready_i    (dcu_lsu_drain_ready_i),
    .own_o            (lsu_dcu_own_o),
    .own_ready_i      (dcu_lsu_own_ready_i),
    .fault_o          (sq_fault),
    .fault_taken_i    (sq_fault_taken),
    .replay_o         (sq_replay)
  );

  // Late store fault on the first finish bus its pipe leaves idle
  // The bus is chosen from the pipes' A3 registers alone, so a kill in this
  // cycle changes only the valid bits of the buses.
  always_comb begin
    logic bus_found;
    bus_found = 1'b0;
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      fault_bus[p] = pipe_finish_free[p] && !bus_found;
      bus_found    = bus_found || pipe_finish_free[p];
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      lsu_gct_finish_o[p] = fault_bus[p] ? sq_fault : pipe_finish[p];
    end
  end

  assign sq_fault_taken = sq_fault.valid && (|fault_bus);

  // ==========================================================================
  // ORDERING FLUSH
  // ==========================================================================
  // Sent in the store's A3, the cycle it finishes, so the GCT never completes
  // the load's group first.
  always_comb begin
    lsu_gct_order_o = pipe_order[0];
    if (pipe_order[1].valid && (!pipe_order[0].valid || gct_older(
            pipe_order[1].gct, pipe_order[0].gct
        ))) begin
      lsu_gct_order_o = pipe_order[1];
    end
  end

  // ==========================================================================
  // ACCESSES AT THE HEAD
  // ==========================================================================
  enc_lsu_head u_head (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .gct_head_i       (gct_head_i),
    .gct_flush_i      (gct_flush_i),
    .gct_complete_i   (gct_complete_i),
    .side_effect_o    (lsu_gct_side_effect_o),
    .lq_entry_i       (lq_head_entry),
    .sq_entry_i       (sq_head_entry),
    .sq_drained_i     (sq_drained),
    .io_o             (lsu_dcu_io_o),
    .io_ready_i       (dcu_lsu_io_ready_i),
    .io_resp_i        (dcu_lsu_io_resp_i),
    .atomic_o         (lsu_dcu_atomic_o),
    .atomic_ready_i   (dcu_lsu_atomic_ready_i),
    .atomic_resp_i    (dcu_lsu_atomic_resp_i),
    .recycle_o        (head_recycle),
    .lq_hold_o        (head_lq_hold),
    .recycle_op_o     (head_recycle_op),
    .recycle_vaddr_o  (head_recycle_vaddr),
    .result_o         (head_result),
    .exc_o            (head_exc)
  );

  // The head unit's result takes pipe 0 in a cycle the LQ leaves free. The
  // walkers take pipe 1 after this, in the pipe mux above.
  always_comb begin
    head_isu_recycle = lq_recycle;
    recycle_op       = lq_recycle_op;
    recycle_vaddr    = lq_recycle_vaddr;
    recycle_hash     = lq_recycle_hash;
    if (head_recycle.valid) begin
      head_isu_recycle[0] = head_recycle;
    end
    if (head_recycle_op.valid) begin
      recycle_op[0]    = head_recycle_op;
      recycle_vaddr[0] = head_recycle_vaddr;
      recycle_hash[0]  = '0;
    end
  end

endmodule

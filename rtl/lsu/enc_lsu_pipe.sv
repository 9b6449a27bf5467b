// One load-store pipe, A0 to A3, for loads and store-address ops.
module enc_lsu_pipe
  import enc_pkg::*;
  import enc_lsu_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,

  // FLUSHES
  // verilator lint_off UNUSEDSIGNAL
  // Shared structs carry fields this module does not read
  input  flush_t                  gct_flush_i,
  input  redirect_t               fxu_redirect_i,

  // ISSUE AND OPERANDS
  input  issue_t                  issue_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                    kill_i,
  input  xlen_t                   base_i,
  input  acc_ctx_t                ls_ctx_i,
  input  acc_ctx_t                hyp_ctx_i,

  // RECYCLED LOAD IN A0
  input  ls_op_t                  recycle_op_i,
  input  vaddr_t                  recycle_vaddr_i,
  input  logic [SETPRED_HASH_W-1:0] recycle_hash_i,
  input  way_hint_t               recycle_way_i,

  // MMU
  output tlb_req_t                mmu_req_o,
  // verilator lint_off UNUSEDSIGNAL
  // The page is enough here, the offset comes from the pipe's adder
  input  tlb_resp_t               mmu_resp_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                    mmu_fill_i,

  // D-CACHE
  output dc_req_a0_t              dcu_req_o,
  output dc_tag_a2_t              dcu_tag_o,
  input  dc_resp_a2_t             dcu_resp_i,
  output dc_miss_req_t            dcu_miss_o,
  input  dc_miss_resp_t           dcu_miss_i,
  // verilator lint_off UNUSEDSIGNAL
  // Shared structs carry fields this module does not read
  input  line_event_t             dcu_event_i,
  // verilator lint_on UNUSEDSIGNAL

  // QUEUE RECORDS
  output addr_rec_t               lq_addr_o,
  output addr_rec_t               sq_addr_o,
  output page_rec_t               lq_page_o,
  output page_rec_t               sq_page_o,
  output outcome_t                outcome_o,
  output walk_outcome_t           walk_outcome_o,
  input  logic                    sta_retry_room_i,
  output sta_retry_t              sta_retry_o,
  output sta_own_t                sta_own_o,
  input  lq_vec_t                 lq_flagged_i,
  input  lq_vec_t                 lq_alone_i,
  input  sq_vec_t                 sq_alone_i,
  input  sq_replay_t              sq_replay_i,

  // STORE QUEUE FORWARDING
  output logic                    fwd_req_o,
  output lsq_id_t                 fwd_sq_id_o,
  output logic [DW_ADDR_W-1:0]    fwd_dw_o,
  output byte_mask_t              fwd_mask_o,
  input  sq_vec_t [DW_BYTES-1:0]  fwd_cand_i,
  output sq_vec_t [DW_BYTES-1:0]  fwd_cand_a2_o,
  output lsq_id_t                 fwd_sq_id_a2_o,
  output logic [PPN_W-1:0]        fwd_ppn_o,
  input  fwd_t                    fwd_i,
  input  lsq_id_t                 sq_noaddr_id_i,
  input  lsq_id_t                 lq_head_i,
  input  lsq_id_t                 sq_head_i,

  // LOAD QUEUE SEARCHES
  output lq_search_t              sta_search_o,
  input  lq_hit_t                 sta_hit_i,
  input  logic                    sta_cancel_i,   // every A2 hit rejected in A3
  output lq_search_t              load_search_o,
  input  lq_hit_t                 load_hit_i,

  // HEAD OP RESULT
  input  xlen_t                   head_result_i,
  input  exc_t                    head_exc_i,
  input  logic                    head_lost_i,    // the SQ refused this op's head-op record

  // RESULTS
  output wb_t                     wb_o,
  output finish_t                 finish_o,
  output logic                    finish_free_o,
  output logic                    reject_o,
  output order_flush_t            order_o,
  output logic                    train_o,
  output logic [DEP_INDEX_W-1:0]  train_index_o
);

  // ==========================================================================
  // KILLS
  // ==========================================================================
  kill_t kill_now;

  assign kill_now = '{
          flush: gct_flush_i.valid,
          redirect: fxu_redirect_i.valid,
          lq_id: fxu_redirect_i.lq_id,
          sq_id: fxu_redirect_i.sq_id,
          lq_head: lq_head_i,
          sq_head: sq_head_i
      };

  // ==========================================================================
  // RF TO A1
  // ==========================================================================
  ls_op_t     a1_op;
  logic       a1_live;
  vaddr_t     a1_vaddr;
  byte_mask_t a1_mask;
  logic       a1_misaligned;
  logic       a1_stale;
  logic       a1_addr_wait;

  enc_lsu_pipe_addr u_addr (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .kill_now_i      (kill_now),
    .issue_i         (issue_i),
    .kill_i          (kill_i),
    .base_i          (base_i),
    .ls_ctx_i        (ls_ctx_i),
    .hyp_ctx_i       (hyp_ctx_i),
    .recycle_op_i    (recycle_op_i),
    .recycle_vaddr_i (recycle_vaddr_i),
    .recycle_hash_i  (recycle_hash_i),
    .recycle_way_i   (recycle_way_i),
    .mmu_req_o       (mmu_req_o),
    .dcu_req_o       (dcu_req_o),
    .dcu_event_i     (dcu_event_i),
    .lq_addr_o       (lq_addr_o),
    .sq_addr_o       (sq_addr_o),
    .lq_flagged_i    (lq_flagged_i),
    .sq_noaddr_id_i  (sq_noaddr_id_i),
    .sq_head_i       (sq_head_i),
    .fwd_req_o       (fwd_req_o),
    .fwd_sq_id_o     (fwd_sq_id_o),
    .fwd_dw_o        (fwd_dw_o),
    .fwd_mask_o      (fwd_mask_o),
    .a1_op_o         (a1_op),
    .a1_live_o       (a1_live),
    .a1_vaddr_o      (a1_vaddr),
    .a1_mask_o       (a1_mask),
    .a1_misaligned_o (a1_misaligned),
    .a1_stale_o      (a1_stale),
    .a1_addr_wait_o  (a1_addr_wait)
  );

  // ==========================================================================
  // A2
  // ==========================================================================
  ls_op_t           a2_op;
  logic             a2_live;
  vaddr_t           a2_vaddr;
  logic [PPN_W-1:0] a2_ppn;
  logic             a2_done;
  reject_e          a2_reason;
  exc_t             a2_exc;
  hyp_trap_t        a2_htrap;
  logic             a2_load_ok;
  logic             a2_own_req;

  enc_lsu_pipe_access u_access (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .kill_now_i       (kill_now),
    .a1_op_i          (a1_op),
    .a1_live_i        (a1_live),
    .a1_vaddr_i       (a1_vaddr),
    .a1_mask_i        (a1_mask),
    .a1_misaligned_i  (a1_misaligned),
    .a1_stale_i       (a1_stale),
    .a1_addr_wait_i   (a1_addr_wait),
    .mmu_resp_i       (mmu_resp_i),
    .dcu_tag_o        (dcu_tag_o),
    .dcu_resp_i       (dcu_resp_i),
    .dcu_event_i      (dcu_event_i),
    .fwd_cand_i       (fwd_cand_i),
    .fwd_cand_a2_o    (fwd_cand_a2_o),
    .fwd_sq_id_a2_o   (fwd_sq_id_a2_o),
    .fwd_ppn_o        (fwd_ppn_o),
    .fwd_i            (fwd_i),
    .sta_retry_room_i (sta_retry_room_i),
    .lq_alone_i       (lq_alone_i),
    .sq_alone_i       (sq_alone_i),
    .sq_replay_i      (sq_replay_i),
    .lq_page_o        (lq_page_o),
    .sq_page_o        (sq_page_o),
    .sta_search_o     (sta_search_o),
    .load_search_o    (load_search_o),
    .a2_op_o          (a2_op),
    .a2_live_o        (a2_live),
    .a2_vaddr_o       (a2_vaddr),
    .a2_ppn_o         (a2_ppn),
    .a2_done_o        (a2_done),
    .a2_reason_o      (a2_reason),
    .a2_exc_o         (a2_exc),
    .a2_htrap_o       (a2_htrap),
    .a2_load_ok_o     (a2_load_ok),
    .a2_own_req_o     (a2_own_req)
  );

  // ==========================================================================
  // A3
  // ==========================================================================
  enc_lsu_pipe_result u_result (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .kill_now_i          (kill_now),
    .a2_op_i             (a2_op),
    .a2_live_i           (a2_live),
    .a2_vaddr_i          (a2_vaddr),
    .a2_ppn_i            (a2_ppn),
    .a2_done_i           (a2_done),
    .a2_reason_i         (a2_reason),
    .a2_exc_i            (a2_exc),
    .a2_htrap_i          (a2_htrap),
    .a2_load_ok_i        (a2_load_ok),
    .a2_own_req_i        (a2_own_req),
    .dcu_resp_i          (dcu_resp_i),
    .fwd_i               (fwd_i),
    .sta_search_valid_i  (sta_search_o.valid),
    .sta_hit_i           (sta_hit_i),
    .sta_cancel_i        (sta_cancel_i),
    .load_search_valid_i (load_search_o.valid),
    .load_hit_i          (load_hit_i),
    .dcu_miss_o          (dcu_miss_o),
    .dcu_miss_i          (dcu_miss_i),
    .dcu_event_i         (dcu_event_i),
    .mmu_fill_i          (mmu_fill_i),
    .outcome_o           (outcome_o),
    .walk_outcome_o      (walk_outcome_o),
    .sta_retry_o         (sta_retry_o),
    .sta_own_o           (sta_own_o),
    .head_result_i       (head_result_i),
    .head_exc_i          (head_exc_i),
    .head_lost_i         (head_lost_i),
    .wb_o                (wb_o),
    .finish_o            (finish_o),
    .finish_free_o       (finish_free_o),
    .reject_o            (reject_o),
    .order_o             (order_o),
    .train_o             (train_o),
    .train_index_o       (train_index_o)
  );

endmodule

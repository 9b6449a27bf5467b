// Assertions of the instruction fetch unit, bound into enc_ifu.
/* verilator lint_off UNUSEDSIGNAL */  // a checker reads only the fields it checks
/* verilator lint_off SYNCASYNCNET */  // the asynchronous reset also disables the properties
module enc_ifu_chk
  import enc_pkg::*;
  import enc_ifu_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           redirect_valid,
    input logic                           restart,
    input logic                           walk_active_q,
    input fence_state_e                   fence_state_q,
    input logic                           miss_idle,
    input logic                           f0_issue,
    input logic                           tag_fill,
    input logic                           data_fill,
    input logic                           deliver,
    input logic                           fault_deliver,
    input logic                           miss_alloc,
    input logic                           miss_free,
    input logic                           tail_pending_q,
    input logic                           stop_q,
    input logic                           out_valid_q,
    input fetch_packet_t                  out_q,
    input logic          [WINDOW_PTR_W:0] window_count,
    input fetch_packet_t                  ifu_idu_fetch_o,
    input logic                           ifu_idu_fetch_valid_o,
    input logic                           idu_ifu_fetch_ready_i,
    input iline_req_t                     ifu_dcu_iline_o,
    input logic                           dcu_ifu_iline_ready_i,
    input logic                           gct_ifu_fence_i_i,
    input logic                           ifu_gct_fence_i_done_o,
    input logic                           lsu_gct_sq_empty_i,
    input itlb_req_t                      ifu_mmu_itlb_req_o,
    input logic                           prefetch_probe,
    input logic                           prefetch_alloc,
    input miss_state_e   [  NUM_MISS-1:0] miss_state,
    input logic                           f1_valid_q,
    input logic                           f1_move
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // IDU HANDSHAKE
  // ==========================================================================
  a_fetch_hold :
  assert property (
    (out_valid_q && !idu_ifu_fetch_ready_i && !restart) ##1 !restart
    |-> out_valid_q && $stable(
      out_q
  ));

  a_fetch_quiet_redirect :
  assert property (redirect_valid |-> !ifu_idu_fetch_valid_o);

  a_fetch_bytes :
  assert property (
    ifu_idu_fetch_valid_o |-> (ifu_idu_fetch_o.last <= 5'd16)
                              && ({1'b0, ifu_idu_fetch_o.first} < ifu_idu_fetch_o.last)
                              && (ifu_idu_fetch_o.pc[CHUNK_OFF_W-1:0] == '0));

  a_fetch_pred_inside :
  assert property (
    ifu_idu_fetch_valid_o && ifu_idu_fetch_o.pred_taken
    |-> ifu_idu_fetch_o.pred_offset >= ifu_idu_fetch_o.first);

  // A packet cut before a refused granule is followed by that granule's fault
  logic   cut_taken_q;
  vaddr_t cut_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_taken_q <= 1'b0;
      cut_end_q   <= '0;
    end else if (restart) begin
      cut_taken_q <= 1'b0;
    end else if (ifu_idu_fetch_valid_o && idu_ifu_fetch_ready_i) begin
      cut_taken_q <= ifu_idu_fetch_o.pmp_cut;
      cut_end_q   <= ifu_idu_fetch_o.pc + VADDR_W'(ifu_idu_fetch_o.last);
    end
  end

  a_pmp_cut_packet :
  assert property (
    ifu_idu_fetch_valid_o && ifu_idu_fetch_o.pmp_cut
    |-> !ifu_idu_fetch_o.pred_taken && !ifu_idu_fetch_o.exc.valid
        && (ifu_idu_fetch_o.last < 5'd16));

  a_pmp_cut_then_fault :
  assert property (
    cut_taken_q && ifu_idu_fetch_valid_o && !restart
    |-> ifu_idu_fetch_o.exc.valid
        && (ifu_idu_fetch_o.pc + VADDR_W'(ifu_idu_fetch_o.first) == cut_end_q));

  a_stopped_quiet :
  assert property (stop_q && !restart |-> !f0_issue && !deliver);

  a_window_bound :
  assert property (window_count <= (WINDOW_PTR_W + 1)'(WINDOW_DEPTH));

  // ==========================================================================
  // ARRAYS AND MISSES
  // ==========================================================================
  a_read_not_fill :
  assert property (f0_issue |-> !tag_fill && !data_fill && !walk_active_q);

  a_line_hold :
  assert property (
    ifu_dcu_iline_o.valid && !dcu_ifu_iline_ready_i
    |=> ifu_dcu_iline_o.valid && $stable(
      ifu_dcu_iline_o
  ));

  a_alloc_free :
  assert property (miss_alloc |-> miss_free && (fence_state_q == FENCE_IDLE));

  // A chunk goes to F1 only with its translation known
  a_itlb_miss_holds :
  assert property (ifu_mmu_itlb_req_o.valid |-> !f0_issue);

  // ==========================================================================
  // FENCE.I
  // ==========================================================================
  a_fence_pulse :
  assert property (ifu_gct_fence_i_done_o |=> !ifu_gct_fence_i_done_o);

  a_fence_order :
  assert property ((fence_state_q == FENCE_DRAIN) ##1 (fence_state_q == FENCE_WALK) |-> $past(
      lsu_gct_sq_empty_i
  ) && $past(
      miss_idle
  ));

  a_fence_no_fill :
  assert property (fence_state_q == FENCE_WALK |-> !tag_fill && !data_fill);

  a_fence_requested :
  assert property (ifu_gct_fence_i_done_o |-> gct_ifu_fence_i_i || $past(gct_ifu_fence_i_i));

  // ==========================================================================
  // PREFETCH
  // ==========================================================================
  a_prefetch_leaves_buffer :
  assert property (prefetch_alloc |-> (miss_state[0] == MISS_IDLE) && (miss_state[1] == MISS_IDLE)
                                      && !miss_alloc);

  a_prefetch_probe_idle :
  assert property (prefetch_probe |-> !f0_issue && (!f1_valid_q || f1_move)
                                      && !tag_fill && !data_fill && !walk_active_q);

  a_prefetch_not_fencing :
  assert property (prefetch_alloc |-> fence_state_q == FENCE_IDLE);

  // ==========================================================================
  // COVERAGE
  // ==========================================================================
  c_prefetch_fill :
  cover property (prefetch_alloc);
  c_fault :
  cover property (fault_deliver);
  c_pmp_cut :
  cover property (ifu_idu_fetch_valid_o && ifu_idu_fetch_o.pmp_cut);
  c_both_busy :
  cover property (!miss_free && !miss_idle);
  c_tail :
  cover property (deliver && tail_pending_q);
  c_fence_wait :
  cover property ((fence_state_q == FENCE_DRAIN) && !miss_idle);

endmodule

bind enc_ifu enc_ifu_chk u_chk (.*);

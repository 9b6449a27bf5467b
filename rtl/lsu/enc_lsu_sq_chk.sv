// Assertions of the store queue's drain order, flush extent and head-op page, bound into enc_lsu_sq.
// verilator lint_off SYNCASYNCNET
// Assertions sample the reset to disable themselves, which is not a flop
module enc_lsu_sq_chk
  import enc_pkg::*;
  import enc_lsu_pkg::*;
(
  // verilator lint_off UNUSEDSIGNAL
  // The checker reads only the fields its properties name
  input logic         clk_i,
  input logic         rst_ni,
  input flush_t       gct_flush_i,
  input redirect_t    fxu_redirect_i,
  input logic         alloc_i,
  input logic [1:0]   alloc_count_i,
  input lsq_id_t      head_q,
  input lsq_id_t      tail_q,
  input lsq_id_t      commit_q,
  input lsq_id_t      commit_next,
  input logic         head_committed,
  input drain_t       drain_o,
  input logic         drain_ready_i,
  input logic         drain_fire,
  input logic         own_hold_q,
  input logic         own_ready_i,
  input logic         head_line_event,
  input sq_vec_t      head_op_q,
  input sq_vec_t      data_valid_q,
  input sq_vec_t      ppn_valid_q,
  input sq_vec_t      way_valid_q,
  input sq_vec_t      owned_q,
  input sq_vec_t      live,
  input logic         head_vpn_valid_q,
  input logic [LSQ_IDX_W-1:0] head_vpn_idx_q,
  input logic [NUM_LS_PIPES-1:0] head_claim,
  input logic [NUM_LS_PIPES-1:0] head_grant,
  input head_entry_t  head_entry_o,
  input page_rec_t [NUM_LS_PIPES-1:0] page_i,
  input own_req_t     own_o,
  input logic         own_asked_q,
  input logic         head_drop,
  input logic         head_fill_event,
  input line_event_t  dcu_event_i
  // verilator lint_on UNUSEDSIGNAL
);

  // PREVIOUS CYCLE
  logic       past_valid_q;
  lsq_id_t    past_head_q;
  lsq_id_t    past_tail_q;
  lsq_id_t    past_commit_q;
  lsq_id_t    past_commit_next_q;
  logic       past_flush_q;
  logic       past_redirect_q;
  lsq_id_t    past_redirect_id_q;
  logic       past_alloc_q;
  logic [1:0] past_count_q;
  logic       past_drain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q       <= 1'b0;
      past_head_q        <= '0;
      past_tail_q        <= '0;
      past_commit_q      <= '0;
      past_commit_next_q <= '0;
      past_flush_q       <= 1'b0;
      past_redirect_q    <= 1'b0;
      past_redirect_id_q <= '0;
      past_alloc_q       <= 1'b0;
      past_count_q       <= '0;
      past_drain_q       <= 1'b0;
    end else begin
      past_valid_q       <= 1'b1;
      past_head_q        <= head_q;
      past_tail_q        <= tail_q;
      past_commit_q      <= commit_q;
      past_commit_next_q <= commit_next;
      past_flush_q       <= gct_flush_i.valid;
      past_redirect_q    <= fxu_redirect_i.valid;
      past_redirect_id_q <= fxu_redirect_i.sq_id;
      past_alloc_q       <= alloc_i;
      past_count_q       <= alloc_count_i;
      past_drain_q       <= drain_o.valid && drain_ready_i;
    end
  end

  // DRAIN ORDER
  a_committed_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lsq_dist(
      commit_q, head_q
  ) <= lsq_dist(
      tail_q, head_q
  ));

  a_drain_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_o.valid |-> head_committed);

  a_head_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q && head_q != past_head_q |->
      head_q == lsq_add(
      past_head_q, (LSQ_IDX_W + 1)'(1)
  ) && past_commit_q != past_head_q);

  a_drain_leaves :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q && past_drain_q |-> head_q == lsq_add(
      past_head_q, (LSQ_IDX_W + 1)'(1)
  ));

  // DRAIN BOUND
  // A committed store whose data, page and owned way are in drains in any
  // cycle the D-cache takes it, unless a line event or an ownership request
  // not yet taken holds it, and such a request is dropped once taken
  logic head_ready_store;

  assign head_ready_store = head_committed && !head_op_q[head_q.idx] && data_valid_q[head_q.idx]
                            && ppn_valid_q[head_q.idx] && way_valid_q[head_q.idx]
                            && owned_q[head_q.idx];

  a_ready_drains :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_ready_store && drain_ready_i && !head_line_event && !own_hold_q |-> drain_fire);

  a_own_hold_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni) own_ready_i |=> !own_hold_q);

  // BUS ERRORS
  // A committed store whose taken ownership request ends in an error fill
  // leaves the queue and is never asked for again. While a taken request
  // waits for its MSHR, no other is shown.
  a_err_drops_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_committed && !head_op_q[head_q.idx] && own_asked_q && head_fill_event
      && dcu_event_i.err |-> head_drop);

  a_drop_leaves :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_drop |=> head_q == lsq_add(
      past_head_q, (LSQ_IDX_W + 1)'(1)
  ));

  a_asked_not_shown :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    own_asked_q |-> !own_o.valid && !own_hold_q);

  // The kept page bits of every translated store rebuild its virtual
  // address for a late fault
  for (genvar p = 0; p < NUM_LS_PIPES; p++) begin : g_page
    a_kept_vaddr :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      page_i[p].valid && !page_i[p].fault |->
        (page_i[p].vpn[VADDR_W-1:KEPT_VADDR_HI] == '0)
        || (page_i[p].vpn[VADDR_W-1:KEPT_VADDR_HI] == '1));
  end

  // FLUSH EXTENT
  a_flush_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q && past_flush_q |-> tail_q == past_commit_next_q);

  a_redirect_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q && !past_flush_q && past_redirect_q |-> tail_q == past_redirect_id_q);

  a_alloc_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q && !past_flush_q && !past_redirect_q |->
      tail_q == (past_alloc_q ? lsq_add(
      past_tail_q, (LSQ_IDX_W + 1)'(past_count_q)
  ) : past_tail_q));

  // HEAD-OP PAGE
  // Every live head op owns the page register
  a_head_op_owns_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    |(head_op_q & live) |->
      head_vpn_valid_q && ((head_op_q & live) == (sq_vec_t'(1) << head_vpn_idx_q)));

  a_head_entry_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_entry_o.valid |-> head_vpn_valid_q && (head_vpn_idx_q == head_q.idx));

  a_grant_claimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (head_grant & ~head_claim) == '0);

endmodule

bind enc_lsu_sq enc_lsu_sq_chk u_chk (.*);

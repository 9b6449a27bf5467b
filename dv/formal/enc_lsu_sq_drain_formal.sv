// Formal harness of the store queue's drain bound: a ready store leaves the head by its second cycle there.
module enc_lsu_sq_drain_formal
  import enc_pkg::*;
  import enc_lsu_pkg::*;
(
  input logic                         clk_i,
  input logic                         flush_i,
  input redirect_t                    fxu_redirect_i,
  input complete_t                    gct_complete_i,
  input logic                         alloc_i,
  input logic [1:0]                   alloc_count_i,
  input ren_group_t                   map_rename_i,
  input logic                         rename_alone_i,
  input addr_rec_t [NUM_LS_PIPES-1:0] addr_i,
  input page_rec_t [NUM_LS_PIPES-1:0] page_i,
  input std_t [NUM_FX_PIPES:0]        std_i,
  input logic                         drain_busy_i   // the D-cache refuses a drain
);

  logic               rst_n;
  logic               started_q = 1'b0;
  flush_t             flush;
  logic [LSQ_IDX_W:0] free;
  lsq_id_t            tail;
  lsq_id_t            head;
  logic               empty;
  drain_t             drain;
  own_req_t           own;
  head_entry_t        head_entry;
  logic               drained;

  // RESET
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end
  assign rst_n = started_q;

  always_comb begin
    flush       = '0;
    flush.valid = flush_i;
  end

  // The D-cache is not held by snoops: it sends no line event, takes every
  // ownership request, and refuses a drain only in cycles the harness picks
  // freely, never twice in a row. Forwarding reads the queue without
  // changing it, so its inputs are idle.
  logic busy_q = 1'b0;
  logic drain_ready;

  always_ff @(posedge clk_i) begin
    busy_q <= drain_busy_i;
  end
  assign drain_ready = !drain_busy_i;

  enc_lsu_sq u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .gct_flush_i    (flush),
    .fxu_redirect_i (fxu_redirect_i),
    .gct_complete_i (gct_complete_i),
    .alloc_i        (alloc_i),
    .alloc_count_i  (alloc_count_i),
    .map_rename_i   (map_rename_i),
    .rename_alone_i (rename_alone_i),
    .sq_free_o      (free),
    .sq_tail_o      (tail),
    .sq_empty_o     (empty),
    .addr_i         (addr_i),
    .page_i         (page_i),
    .std_i          (std_i),
    .dcu_event_i    ('0),
    .sta_own_i      ('0),
    .fwd_req_i      ('0),
    .fwd_sq_id_i    ('0),
    .fwd_dw_i       ('0),
    .fwd_mask_i     ('0),
    .fwd_cand_o     (),
    .fwd_cand_a2_i  ('0),
    .fwd_sq_id_a2_i ('0),
    .fwd_ppn_i      ('0),
    .fwd_o          (),
    .noaddr_id_o    (),
    .data_valid_o   (),
    .sq_head_o      (head),
    .alone_o        (),
    .head_entry_o   (head_entry),
    .drained_o      (drained),
    .drain_o        (drain),
    .drain_ready_i  (drain_ready),
    .own_o          (own),
    .own_ready_i    (1'b1),
    .fault_o        (),
    .fault_taken_i  (1'b0),
    .replay_o       ()
  );

  // COMMIT POINT
  // The first store not yet committed, advanced by the completions
  lsq_id_t commit_q = '0;
  lsq_id_t commit_next;

  assign commit_next = gct_complete_i.valid
                       ? lsq_add(commit_q, (LSQ_IDX_W + 1)'(gct_complete_i.n_stores)) : commit_q;

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      commit_q <= commit_next;
    end
  end

  function automatic logic uncommitted(logic [LSQ_IDX_W-1:0] idx, lsq_id_t commit, lsq_id_t tail_id);
    return (queue_pos(idx, commit.idx) < lsq_dist(tail_id, commit)[LSQ_IDX_W-1:0])
           || (lsq_dist(tail_id, commit) == (LSQ_IDX_W + 1)'(SQ_DEPTH));
  endfunction

  // INPUTS
  // The IDU allocates only into free entries and never with a flush or a
  // mispredict. A completion commits only stores that are allocated. A
  // mispredict restores a tail between the commit point after this cycle's
  // completion and the current tail. Address, page and data records name
  // an entry that is allocated and not committed.
  always_comb begin
    if (!rst_n) begin
      assume (!alloc_i && !flush_i && !fxu_redirect_i.valid && !gct_complete_i.valid);
    end
    if (busy_q) begin
      assume (!drain_busy_i);
    end
    if (alloc_i) begin
      assume ((LSQ_IDX_W + 1)'(alloc_count_i) <= free);
      assume (!flush_i && !fxu_redirect_i.valid);
    end
    if (gct_complete_i.valid) begin
      assume ((LSQ_IDX_W + 1)'(gct_complete_i.n_stores) <= lsq_dist(tail, commit_q));
    end
    if (fxu_redirect_i.valid) begin
      assume (lsq_dist(fxu_redirect_i.sq_id, commit_next) <= lsq_dist(tail, commit_next));
    end
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      if (addr_i[p].valid) begin
        assume (uncommitted(addr_i[p].idx, commit_q, tail));
      end
      if (page_i[p].valid) begin
        assume (uncommitted(page_i[p].idx, commit_q, tail));
      end
    end
    for (int d = 0; d <= NUM_FX_PIPES; d++) begin
      if (std_i[d].valid) begin
        assume (lsq_dist(std_i[d].sq_id, commit_q) < lsq_dist(tail, commit_q));
      end
    end
  end

  // READY STORE
  // The store at the head is committed, its data and page are in, and its
  // way is held in M or E, as the queue's own entry flags give them
  logic ready;

  assign ready = u_dut.head_committed && !u_dut.head_op_q[head.idx]
                 && u_dut.data_valid_q[head.idx] && u_dut.ppn_valid_q[head.idx]
                 && u_dut.way_valid_q[head.idx] && u_dut.owned_q[head.idx];

  // CYCLES AT THE HEAD
  // Earlier cycles in which the store now at the head was already ready there
  logic [1:0] wait_q = '0;
  lsq_id_t    wait_head_q;

  always_ff @(posedge clk_i) begin
    wait_head_q <= head;
    if (!rst_n || !ready) begin
      wait_q <= '0;
    end else if (head != wait_head_q) begin
      wait_q <= 2'd1;
    end else if (wait_q != 2'd3) begin
      wait_q <= wait_q + 2'd1;
    end
  end

  // CHECKS
  // A ready store drains in its first or second cycle at the head
  always_comb begin
    if (rst_n && ready && head == wait_head_q) begin
      assert (wait_q < 2'd2);
    end
  end

endmodule

// Formal harness of the store queue: committed stores drain once and in order, removed stores never.
module enc_lsu_sq_formal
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
  input line_event_t                  dcu_event_i,
  input sta_own_t [NUM_LS_PIPES-1:0]  sta_own_i,
  input logic                         fault_taken_i,
  input logic                         drain_ready_i,
  input logic                         own_ready_i,
  input logic                         watch_i       // follow the first store allocated in this cycle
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

  // Forwarding reads the queue without changing it, so its inputs are idle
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
    .dcu_event_i    (dcu_event_i),
    .sta_own_i      (sta_own_i),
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
    .drain_ready_i  (drain_ready_i),
    .own_o          (own),
    .own_ready_i    (own_ready_i),
    .fault_o        (),
    .fault_taken_i  (fault_taken_i),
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

  // PREVIOUS CYCLE
  logic    past_q = 1'b0;
  lsq_id_t past_head_q;
  lsq_id_t past_tail_q;
  lsq_id_t past_commit_q;
  lsq_id_t past_commit_next_q;
  logic    past_flush_q;
  logic    past_redirect_q;
  lsq_id_t past_redirect_id_q;
  logic    past_alloc_q;
  logic [1:0] past_count_q;
  logic    past_drain_q;

  always_ff @(posedge clk_i) begin
    past_q             <= rst_n;
    past_head_q        <= head;
    past_tail_q        <= tail;
    past_commit_q      <= commit_q;
    past_commit_next_q <= commit_next;
    past_flush_q       <= flush_i;
    past_redirect_q    <= fxu_redirect_i.valid;
    past_redirect_id_q <= fxu_redirect_i.sq_id;
    past_alloc_q       <= alloc_i;
    past_count_q       <= alloc_count_i;
    past_drain_q       <= drain.valid && drain_ready_i;
  end

  // WATCHED STORE
  // One allocated store, with two bits of its page and of its doubleword
  // as the last records wrote them. It must drain with them while it is at
  // the head, and leave the queue there.
  logic                 armed_q = 1'b0;
  logic [LSQ_IDX_W-1:0] watch_q;
  logic                 paged_q;
  logic [1:0]           ppn_q;
  logic                 offset_set_q;
  logic [1:0]           offset_q;


  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      if (armed_q) begin
        for (int p = 0; p < NUM_LS_PIPES; p++) begin
          if (addr_i[p].valid && addr_i[p].idx == watch_q) begin
            offset_set_q <= 1'b1;
            offset_q     <= addr_i[p].vaddr[4:3];
          end
          if (page_i[p].valid && page_i[p].idx == watch_q) begin
            paged_q <= 1'b1;
            ppn_q   <= page_i[p].ppn[1:0];
          end
        end
        if (head.idx == watch_q && u_dut.head_next != head) begin
          armed_q <= 1'b0;
        end
        if (flush_i || fxu_redirect_i.valid) begin
          armed_q <= 1'b0;
        end
      end else if (alloc_i && alloc_count_i != '0 && watch_i) begin
        armed_q      <= 1'b1;
        watch_q      <= tail.idx;
        paged_q      <= 1'b0;
        offset_set_q <= 1'b0;
      end
    end
  end

  // CHECKS
  logic [LSQ_IDX_W:0] committed;

  assign committed = lsq_dist(commit_q, head);

  always_comb begin
    if (rst_n) begin
      // The queue's own commit point is the reference's. The proof needs
      // this invariant and converges faster with it stated.
      assert (u_dut.commit_q == commit_q);

      // Only committed stores drain or leave
      assert (committed <= lsq_dist(tail, head));
      if (drain.valid) begin
        assert (committed != '0);
      end
      if (armed_q && head.idx == watch_q && drain.valid) begin
        assert (paged_q);
        assert (drain.paddr[12+:2] == ppn_q);
        if (offset_set_q) begin
          assert (drain.paddr[4:3] == offset_q);
        end
      end
    end
    if (rst_n && past_q) begin
      // The head moves by one at most, past a committed store, and always
      // after a drain was taken
      if (head != past_head_q) begin
        assert (head == lsq_add(past_head_q, (LSQ_IDX_W + 1)'(1)));
        assert (lsq_dist(past_commit_q, past_head_q) != '0);
      end
      if (past_drain_q) begin
        assert (head == lsq_add(past_head_q, (LSQ_IDX_W + 1)'(1)));
      end

      // A flush keeps exactly the committed stores, a mispredict the stores
      // before its tail, and an allocation adds its stores
      if (past_flush_q) begin
        assert (tail == past_commit_next_q);
      end else if (past_redirect_q) begin
        assert (tail == past_redirect_id_q);
      end else if (past_alloc_q) begin
        assert (tail == lsq_add(past_tail_q, (LSQ_IDX_W + 1)'(past_count_q)));
      end else begin
        assert (tail == past_tail_q);
      end
    end
  end

endmodule

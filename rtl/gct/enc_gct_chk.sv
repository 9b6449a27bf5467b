// Assertions of the completion table, bound into enc_gct.
module enc_gct_chk
  import enc_pkg::*;
  import enc_gct_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  gct_tag_t                   head_q,
  input  gct_tag_t                   tail_q,
  input  logic [GCT_IDX_W-1:0]       free_q,
  input  logic                       dispatch,
  input  logic                       do_complete,
  input  logic                       head_ready,
  input  logic                       complete_valid,
  input  gct_tag_t                   complete_gct,
  input  logic                       flush_valid,
  input  logic                       redirect_valid,
  input  logic                       sys_valid,
  input  logic [11:0]                sys_csr,
  input  logic [11:0]                sys_csr_kept,
  input  logic                       fence_i_req,
  input  logic                       fence_i_done,
  input  logic                       trap_irq,
  input  logic                       last_flush,
  input  logic                       wfi_complete,
  input  logic                       irq_wake,
  input  logic                       head_serial,
  input  logic [SLOTS-1:0]           head_live,
  input  logic [SLOTS-1:0]           head_done,
  // Only the live bits of the completion are read
  /* verilator lint_off UNUSEDSIGNAL */
  input  complete_t                  complete,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                       redirect,
  input  gct_tag_t                   redirect_gct
);

  // Assertions read rst_ni only to disable themselves
  /* verilator lint_off SYNCASYNCNET */

  // ==========================================================================
  // OCCUPANCY
  // ==========================================================================
  function automatic int unsigned occupancy(gct_tag_t head, gct_tag_t tail);
    if (head.wrap == tail.wrap) return int'(tail.idx) - int'(head.idx);
    return int'(tail.idx) + GCT_DEPTH - int'(head.idx);
  endfunction

  a_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupancy(
      head_q, tail_q
  ) <= GCT_DEPTH && head_q.idx < GCT_IDX_W'(GCT_DEPTH) && tail_q.idx < GCT_IDX_W'(GCT_DEPTH))
  else $error("gct: head or tail out of range");

  a_free_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(free_q) == GCT_DEPTH - int'(occupancy(
      head_q, tail_q
  )))
  else $error("gct: free count disagrees with the pointers");

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch |-> free_q != '0)
  else $error("gct: dispatch into a full table");

  // ==========================================================================
  // COMPLETION
  // ==========================================================================
  a_complete_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) do_complete |-> head_ready)
  else $error("gct: group completed with a live slot unfinished");

  // Flushes never move the head, so every completion names the tag after
  // the one before it
  gct_tag_t last_gct_q;
  logic     last_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_gct_q   <= '0;
      last_valid_q <= 1'b0;
    end else if (complete_valid) begin
      last_gct_q   <= complete_gct;
      last_valid_q <= 1'b1;
    end
  end

  a_complete_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete_valid && last_valid_q |-> complete_gct == gct_next(
      last_gct_q
  ))
  else $error("gct: completions out of order");

  a_complete_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    do_complete |-> (head_live & ~head_done) == '0)
  else $error("gct: group completed with a live slot not done");

  // ==========================================================================
  // POINTER STEPS
  // ==========================================================================
  // The registered outputs of a cycle against the pointers and events of
  // the cycle before
  logic             past_valid_q;
  gct_tag_t         past_head_q;
  gct_tag_t         past_tail_q;
  logic             past_dispatch_q;
  logic             past_redirect_q;
  gct_tag_t         past_redirect_gct_q;
  logic [SLOTS-1:0] past_head_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q        <= 1'b0;
      past_head_q         <= '0;
      past_tail_q         <= '0;
      past_dispatch_q     <= 1'b0;
      past_redirect_q     <= 1'b0;
      past_redirect_gct_q <= '0;
      past_head_live_q    <= '0;
    end else begin
      past_valid_q        <= 1'b1;
      past_head_q         <= head_q;
      past_tail_q         <= tail_q;
      past_dispatch_q     <= dispatch;
      past_redirect_q     <= redirect;
      past_redirect_gct_q <= redirect_gct;
      past_head_live_q    <= head_live;
    end
  end

  logic [SLOTS-1:0] complete_live;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      complete_live[k] = complete.slot[k].live;
    end
  end

  a_complete_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q && complete_valid |->
      complete_gct == past_head_q && past_head_q != past_tail_q
      && head_q == gct_next(
      past_head_q
  ) && complete_live == past_head_live_q)
  else $error("gct: completion is not the head group, whole");

  a_head_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q && !complete_valid |-> head_q == past_head_q)
  else $error("gct: head moved without a completion");

  a_flush_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_valid |-> tail_q == head_q && !complete_valid)
  else $error("gct: flush left a group in flight");

  a_redirect_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q && !flush_valid && past_redirect_q |-> tail_q == gct_next(
      past_redirect_gct_q
  ))
  else $error("gct: mispredict did not keep exactly the groups up to its own");

  a_dispatch_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q && !flush_valid && !past_redirect_q |->
      tail_q == (past_dispatch_q ? gct_next(
      past_tail_q
  ) : past_tail_q))
  else $error("gct: tail moved other than by one dispatch");

  // The completion proof assumes both of the FXU. The index must lie inside
  // the table, because the age compare alone takes one past the last entry
  // once the live range wraps. A mispredict that meets a flush is exempt
  // from the second: its branch was in EX when the flush was decided, and
  // the table, already empty, ignores it.
  a_redirect_in_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    redirect_valid |-> redirect_gct.idx < GCT_IDX_W'(GCT_DEPTH))
  else $error("gct: mispredict tag index %0d past the table", redirect_gct.idx);

  a_redirect_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) redirect |-> in_flight(
      redirect_gct, head_q, tail_q
  ))
  else
    $error(
        "gct: mispredict tag %0d:%0d not between head %0d:%0d and tail %0d:%0d",
        redirect_gct.wrap,
        redirect_gct.idx,
        head_q.wrap,
        head_q.idx,
        tail_q.wrap,
        tail_q.idx
    );

  a_one_flush_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_valid |-> !dispatch || !redirect_valid)
  else $error("gct: flush together with a dispatch and a mispredict");

  // ==========================================================================
  // SERIALIZERS
  // ==========================================================================
  a_fence_i_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fence_i_req && !fence_i_done |=> fence_i_req)
  else $error("gct: FENCE.I request dropped before done");

  a_sys_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sys_valid |-> sys_csr == sys_csr_kept)
  else $error("gct: system op address differs from the one dispatched");

  a_sys_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sys_valid |-> occupancy(
      head_q, tail_q
  ) != 0)
  else $error("gct: system op with no group in flight");

  // ==========================================================================
  // INTERRUPTS AND WFI
  // ==========================================================================
  a_irq_not_after_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trap_irq |-> !last_flush)
  else $error("gct: interrupt taken in the cycle after a flush");

  a_irq_not_over_serializer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trap_irq && occupancy(
      head_q, tail_q
  ) != 0 |-> !head_serial)
  else $error("gct: interrupt taken over a serializer at the head");

  a_wfi_woken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wfi_complete |-> irq_wake)
  else $error("gct: WFI completed with no interrupt pending and enabled");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enc_gct enc_gct_chk u_chk (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .head_q         (head_q),
  .tail_q         (tail_q),
  .free_q         (free_q),
  .dispatch       (dispatch),
  .do_complete    (do_complete),
  .head_ready     (u_head.head_ready),
  .complete_valid (gct_complete_o.valid),
  .complete_gct   (gct_complete_o.gct),
  .flush_valid    (gct_flush_o.valid),
  .redirect_valid (fxu_redirect_i.valid),
  .sys_valid      (fxu_gct_sys_i.valid),
  .sys_csr        (fxu_gct_sys_i.csr),
  .sys_csr_kept   (sys_csr_q),
  .fence_i_req    (gct_ifu_fence_i_o),
  .fence_i_done   (ifu_gct_fence_i_done_i),
  .trap_irq       (trap_irq),
  .last_flush     (gct_flush_o.valid),
  .wfi_complete   (do_complete && u_head.head_sys && u_head.sys_op_q == SYS_WFI),
  .irq_wake       (irq_wake),
  .head_serial    (head_entry.serial),
  .head_live      (head_live),
  .head_done      (head_done),
  .complete       (gct_complete_o),
  .redirect       (redirect),
  .redirect_gct   (fxu_redirect_i.gct)
);

// Assertions of the surprise-direction table, bound into enc_bpu_sdt.
/* verilator lint_off UNUSEDSIGNAL */  // a checker reads only the fields it checks
/* verilator lint_off SYNCASYNCNET */  // the asynchronous reset also disables the properties
module enc_bpu_sdt_chk
  import enc_pkg::*;
  import enc_bpu_pkg::*;
(
  input logic               clk_i,
  input logic               rst_ni,
  input logic               walk_i,
  input logic               search_read_i,
  input logic         [1:0] queue_count_q,
  input logic               queue_push,
  input logic               queue_pop,
  input logic               modify_valid_q,
  input logic               ram_re,
  input logic               ram_we,
  input sdt_row_idx_t       ram_raddr,
  input sdt_row_idx_t       ram_waddr
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // UPDATE QUEUE
  // ==========================================================================
  a_queue_bound :
  assert property (queue_count_q <= 2'(SDT_QUEUE_DEPTH));

  // Every SDT update comes with a BTB row write, which leaves B1 a free
  // cycle before the next update read, so the queue never fills
  a_queue_never_full :
  assert property (queue_count_q != 2'(SDT_QUEUE_DEPTH));

  a_queue_no_overflow :
  assert property (queue_push |-> (queue_count_q != 2'(SDT_QUEUE_DEPTH)) || queue_pop);

  a_queue_no_underflow :
  assert property (queue_pop |-> queue_count_q != '0);

  // ==========================================================================
  // READ-MODIFY-WRITE
  // ==========================================================================
  a_update_read_free :
  assert property (queue_pop |-> !search_read_i && !modify_valid_q && !walk_i);

  a_write_after_read :
  assert property (queue_pop |=> modify_valid_q && ram_we);

  a_one_update_in_flight :
  assert property (modify_valid_q |-> !queue_pop);

  // ==========================================================================
  // COVERAGE
  // ==========================================================================
  c_update_waits :
  cover property ((queue_count_q != '0) && search_read_i);
  c_update_behind_waiting :
  cover property (queue_push && (queue_count_q != '0));

  // The simulator reports no cover hits, so the update behind a waiting one is also counted
  int unsigned behind_waiting_count;

  always @(posedge clk_i) begin
    if (rst_ni && queue_push && (queue_count_q != '0)) begin
      behind_waiting_count++;
    end
  end

  final begin
    $display("SDT updates behind a waiting one: %0d", behind_waiting_count);
  end

endmodule

bind enc_bpu_sdt enc_bpu_sdt_chk u_chk (.*);

// Assertions on the instruction buffer pointers and count, bound into enc_idu_fetch_buffer.
module enc_idu_fetch_buffer_chk
  import enc_idu_pkg::*;
(
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic [IBUF_IDX_W-1:0] head_q,
  input logic [IBUF_DEPTH-1:0] head_select_q,
  input logic [IBUF_DEPTH:0]   fill_q
);

  default clocking cb @(posedge clk_i);
  endclocking
  // Assertions sample the reset synchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // HEAD POINTER COPIES
  a_head_select_matches :
  assert property (head_select_q == IBUF_DEPTH'(1) << head_q)
  else $error("one-hot head %b disagrees with head pointer %0d", head_select_q, head_q);

  // PACKET COUNT
  a_fill_onehot :
  assert property ($onehot(fill_q))
  else $error("packet count %b is not one-hot", fill_q);

endmodule

bind enc_idu_fetch_buffer enc_idu_fetch_buffer_chk u_chk (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .head_q        (head_q),
  .head_select_q (head_select_q),
  .fill_q        (fill_q)
);

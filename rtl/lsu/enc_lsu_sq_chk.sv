// Assertions of the store queue's head-op page, bound into enc_lsu_sq.
// verilator lint_off SYNCASYNCNET
// Assertions sample the reset to disable themselves, which is not a flop
module enc_lsu_sq_chk
  import enc_pkg::*;
  import enc_lsu_pkg::*;
(
  // verilator lint_off UNUSEDSIGNAL
  // The checker reads only the fields its properties name
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  sq_vec_t                       live,
  input  sq_vec_t                       head_op_q,
  input  logic                          head_vpn_valid_q,
  input  logic [LSQ_IDX_W-1:0]          head_vpn_idx_q,
  input  logic [NUM_LS_PIPES-1:0]       head_claim,
  input  logic [NUM_LS_PIPES-1:0]       head_grant,
  input  head_entry_t                   head_entry_o,
  input  lsq_id_t                       head_q
  // verilator lint_on UNUSEDSIGNAL
);

  // Every live head op owns the page register
  a_head_op_owns_page: assert property (@(posedge clk_i) disable iff (!rst_ni)
    |(head_op_q & live) |->
      head_vpn_valid_q && ((head_op_q & live) == (sq_vec_t'(1) << head_vpn_idx_q)));

  a_head_entry_page: assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_entry_o.valid |-> head_vpn_valid_q && (head_vpn_idx_q == head_q.idx));

  a_grant_claimed: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (head_grant & ~head_claim) == '0);

endmodule

bind enc_lsu_sq enc_lsu_sq_chk u_chk (.*);

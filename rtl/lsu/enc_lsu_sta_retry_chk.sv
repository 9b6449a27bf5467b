// Assertions of the STA retries that take LS1, bound into enc_lsu_sta_retry.
// verilator lint_off SYNCASYNCNET
// Assertions sample the reset to disable themselves, which is not a flop
module enc_lsu_sta_retry_chk
  import enc_pkg::*;
  import enc_lsu_pkg::*;
(
  // verilator lint_off UNUSEDSIGNAL
  // The checker reads only the fields its properties name
  input logic                          clk_i,
  input logic                          rst_ni,
  input sta_retry_t [NUM_LS_PIPES-1:0] sta_retry_i,
  input logic       [NUM_LS_PIPES-1:0] room_o,
  input logic                          walk_claim_i,
  input logic                          claim_o,
  input logic                          is_o,
  input ls_op_t                        op_o
  // verilator lint_on UNUSEDSIGNAL
);

  // A PTE read has the slot first
  a_walk_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim_o |-> !walk_claim_i);

  a_claim_then_is :
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim_o |=> is_o);

  for (genvar p = 0; p < NUM_LS_PIPES; p++) begin : g_pipe
    // An STA is held only where its A2 found room
    a_held_with_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sta_retry_i[p].valid |-> $past(
        room_o[p]
    ));
  end

  a_sent_as_sta :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    op_o.valid |-> !op_o.load && !op_o.walk && op_o.recycled);

endmodule

bind enc_lsu_sta_retry enc_lsu_sta_retry_chk u_chk (.*);

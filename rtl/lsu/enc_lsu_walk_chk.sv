// Assertions of the walkers' PTE reads in the LSU, bound into enc_lsu_walk.
// verilator lint_off SYNCASYNCNET
// Assertions sample the reset to disable themselves, which is not a flop
module enc_lsu_walk_chk
  import enc_pkg::*;
(
  // verilator lint_off UNUSEDSIGNAL
  // The checker reads only the fields its properties name
  input logic       clk_i,
  input logic       rst_ni,
  input walk_req_t  mmu_lsu_walk_req_i,
  input logic       lsu_mmu_walk_ready_o,
  input walk_resp_t lsu_mmu_walk_resp_o,
  input logic       claim_o,
  input logic       is_o
  // verilator lint_on UNUSEDSIGNAL
);

  // A claimed slot is announced in IS in the next cycle
  a_claim_then_is :
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim_o |=> is_o);

  a_answer_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lsu_mmu_walk_resp_o.valid |-> !$isunknown(
      lsu_mmu_walk_resp_o.data
  ) || lsu_mmu_walk_resp_o.err);

endmodule

bind enc_lsu_walk enc_lsu_walk_chk u_chk (.*);

// Assertions of the page table walker's reads and end, bound into enc_mmu_walker.
// verilator lint_off SYNCASYNCNET
// Assertions sample the reset to disable themselves, which is not a flop
module enc_mmu_walker_chk
  import enc_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic read_valid_o,
  input logic read_ready_i,
  input logic resp_valid_i,
  input logic idle_o,
  input logic done_o
);

  // Granted read not yet answered
  logic in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= 1'b0;
    end else if (resp_valid_i) begin
      in_flight_q <= 1'b0;
    end else if (read_valid_o && read_ready_i) begin
      in_flight_q <= 1'b1;
    end
  end

  a_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid_o |-> !in_flight_q);

  // The walk is done, killed back to idle or asks for its next read within
  // three cycles of an answer
  a_end_after_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resp_valid_i && in_flight_q |=> ##[0:2] (done_o || idle_o || read_valid_o));

endmodule

bind enc_mmu_walker enc_mmu_walker_chk u_walker_chk (.*);

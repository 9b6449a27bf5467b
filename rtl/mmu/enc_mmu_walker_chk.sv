// Assertions of the page table walker's reads, lookups and end, bound into enc_mmu_walker.
// verilator lint_off SYNCASYNCNET
// Assertions sample the reset to disable themselves, which is not a flop
module enc_mmu_walker_chk
  import enc_pkg::*;
  import enc_mmu_pkg::*;
(
  input logic          clk_i,
  input logic          rst_ni,
  // verilator lint_off UNUSEDSIGNAL
  // Only the valid bits of the start and the lookups are watched
  input walk_start_t   start_i,
  input logic          kill_i,
  input logic          read_valid_o,
  input logic          read_ready_i,
  input logic          resp_valid_i,
  input glookup_req_t  lookup_o,
  input logic          lookup_grant_i,
  input glookup_resp_t lookup_resp_i,
  // verilator lint_on UNUSEDSIGNAL
  input logic          idle_o,
  input logic          done_o
);

  localparam int unsigned MAX_READS = 24;  // Sv48 under Sv48x4
  localparam int unsigned MAX_LOOKUPS = 5;  // four VS-stage PTEs and the final address

  // Granted read not yet answered, and granted lookup
  logic in_flight_q;
  logic lookup_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= 1'b0;
      lookup_q    <= 1'b0;
    end else begin
      lookup_q <= lookup_o.valid && lookup_grant_i;
      if (resp_valid_i) begin
        in_flight_q <= 1'b0;
      end else if (read_valid_o && read_ready_i) begin
        in_flight_q <= 1'b1;
      end
    end
  end

  // Reads and lookups of the walk in progress
  logic [4:0] reads_q;
  logic [2:0] lookups_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q   <= '0;
      lookups_q <= '0;
    end else if (idle_o) begin
      reads_q   <= '0;
      lookups_q <= '0;
    end else begin
      if (read_valid_o && read_ready_i) begin
        reads_q <= reads_q + 1'b1;
      end
      if (lookup_o.valid && lookup_grant_i) begin
        lookups_q <= lookups_q + 1'b1;
      end
    end
  end

  logic answer;

  assign answer = (resp_valid_i && in_flight_q) || (lookup_resp_i.valid && lookup_q);

  a_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid_o |-> !in_flight_q);

  // Within three cycles of an answer, in either stage, the walk is done,
  // killed back to idle, or asks for its next read or lookup
  a_end_after_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    answer |=> ##[0:2] (done_o || idle_o || read_valid_o || lookup_o.valid));

  // A lookup is held until it is granted
  a_lookup_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_o.valid && !lookup_grant_i && !kill_i |=> lookup_o.valid);

  a_read_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_valid_o && read_ready_i |-> (reads_q < 5'(MAX_READS)));

  a_lookup_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_o.valid && lookup_grant_i |-> (lookups_q < 3'(MAX_LOOKUPS)));

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i.valid |-> idle_o);

endmodule

bind enc_mmu_walker enc_mmu_walker_chk u_walker_chk (.*);

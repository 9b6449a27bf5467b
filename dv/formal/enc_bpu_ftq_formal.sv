// Formal harness of the fetch target queue: entries leave in order, each once, none lost.
module enc_bpu_ftq_formal
  import enc_pkg::*;
  import enc_bpu_pkg::*;
(
  input logic       clk_i,
  input logic       flush_i,
  input logic       push_i,
  input ftq_entry_t push_entry_i,
  input logic       ready_i,
  input logic       watch_i      // follow the entry pushed in this cycle
);

  logic                 rst_n;
  logic                 started_q = 1'b0;
  logic [FTQ_IDX_W-1:0] push_idx;
  logic [FTQ_IDX_W:0]   count;
  logic                 valid;
  ftq_entry_t           entry;
  logic                 pop;

  // RESET
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end
  assign rst_n = started_q;

  enc_bpu_ftq u_dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .flush_i      (flush_i),
    .push_i       (push_i),
    .push_entry_i (push_entry_i),
    .push_idx_o   (push_idx),
    .count_o      (count),
    .valid_o      (valid),
    .entry_o      (entry),
    .ready_i      (ready_i)
  );

  assign pop = valid && ready_i;

  // REFERENCE
  // The occupancy, and one watched entry: two bits of its start and of its
  // target, and how many entries are ahead of it. It must reach the head
  // and leave there. The other entries carry any values, so two bits are
  // enough to tell the watched entry from a wrong one.
  logic [FTQ_IDX_W:0]   held_q = '0;
  logic                 armed_q = 1'b0;
  logic [FTQ_IDX_W:0]   ahead_q = '0;
  logic [2:1]           start_q = '0;
  logic [2:1]           target_q = '0;
  logic [FTQ_IDX_W:0]   ahead_now;

  assign ahead_now = held_q - (FTQ_IDX_W + 1)'(pop);

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      if (flush_i) begin
        held_q  <= '0;
        armed_q <= 1'b0;
      end else begin
        held_q <= held_q + (FTQ_IDX_W + 1)'(push_i) - (FTQ_IDX_W + 1)'(pop);
        if (armed_q) begin
          if (pop && ahead_q == '0) begin
            armed_q <= 1'b0;
          end else if (pop) begin
            ahead_q <= ahead_q - 1'b1;
          end
        end else if (push_i && watch_i && !(pop && held_q == '0)) begin
          armed_q  <= 1'b1;
          ahead_q  <= ahead_now;
          start_q  <= push_entry_i.start_pc[2:1];
          target_q <= push_entry_i.target[2:1];
        end
      end
    end
  end

  // INPUTS
  // The predictor pushes only while the queue has room.
  always_comb begin
    if (!rst_n) begin
      assume (!push_i && !flush_i);
    end
    if (push_i) begin
      assume (count < (FTQ_IDX_W + 1)'(FTQ_DEPTH));
    end
  end

  // CHECKS
  always_comb begin
    if (rst_n) begin
      assert (count == held_q);
      assert (flush_i || valid == (held_q != '0 || push_i));
      if (!flush_i && armed_q && ahead_q == '0) begin
        assert (valid);
        assert (entry.start_pc[2:1] == start_q);
        assert (entry.target[2:1] == target_q);
      end
      if (armed_q) begin
        assert (ahead_q < held_q);
      end
      // An entry pushed into an empty queue leaves in the same cycle
      if (!flush_i && push_i && held_q == '0) begin
        assert (valid && entry.start_pc[2:1] == push_entry_i.start_pc[2:1] &&
                entry.target[2:1] == push_entry_i.target[2:1]);
      end
    end
  end

endmodule

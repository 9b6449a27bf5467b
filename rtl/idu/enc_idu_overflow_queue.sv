// Overflow queue of decoded instructions between D2 and group formation.
module enc_idu_overflow_queue
  import enc_pkg::*;
  import enc_idu_pkg::*;
(
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic                             flush_i,

  input  logic [DECODE_WIDTH-1:0]          write_i,      // a prefix of the slots
  input  decoded_inst_t [DECODE_WIDTH-1:0] write_inst_i,
  output logic                             room_o,       // three entries free

  output logic [DECODE_WIDTH-1:0]          head_valid_o,
  output decoded_inst_t [DECODE_WIDTH-1:0] head_inst_o,
  input  logic [1:0]                       pop_i,
  output logic [OQ_CNT_W-1:0]              count_o
);

  decoded_inst_t [OQ_DEPTH-1:0] entry_q;
  logic [OQ_IDX_W-1:0]          head_q;
  logic [OQ_IDX_W-1:0]          tail_q;
  logic [OQ_CNT_W-1:0]          count_q;
  logic [1:0]                   write_count;

  assign room_o      = (count_q <= OQ_CNT_W'(OQ_DEPTH - DECODE_WIDTH));
  assign count_o     = count_q;
  assign write_count = {1'b0, write_i[0]} + {1'b0, write_i[1]} + {1'b0, write_i[2]};

  // ==========================================================================
  // HEAD READ
  // ==========================================================================
  always_comb begin
    for (int k = 0; k < DECODE_WIDTH; k++) begin
      head_valid_o[k] = (count_q > OQ_CNT_W'(k));
      head_inst_o[k]  = entry_q[head_q + OQ_IDX_W'(k)];
    end
  end

  // ==========================================================================
  // POINTERS
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else if (flush_i) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_q + OQ_IDX_W'(pop_i);
      tail_q  <= tail_q + OQ_IDX_W'(write_count);
      count_q <= count_q + OQ_CNT_W'(write_count) - OQ_CNT_W'(pop_i);
    end
  end

  // Entries are not reset
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < DECODE_WIDTH; k++) begin
      if (write_i[k] && !flush_i) begin
        entry_q[tail_q+OQ_IDX_W'(k)] <= write_inst_i[k];
      end
    end
  end

endmodule

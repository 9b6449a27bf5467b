// Load-store dependence predictor: one bit per load PC index, cleared periodically.
module enc_lsu_dep
  import enc_pkg::*;
  import enc_lsu_pkg::*;
(
  input  logic                               clk_i,
  input  logic                               rst_ni,

  // LOOKUP IN D3
  input  logic [SLOTS-1:0][DEP_INDEX_W-1:0]  lookup_index_i,
  output logic [SLOTS-1:0]                   lookup_flagged_o,

  // TRAINING ON A VIOLATION
  input  logic                               train_i,
  input  logic [DEP_INDEX_W-1:0]             train_index_i
);

  logic [DEP_ENTRIES-1:0] table_q;
  logic [DEP_CLEAR_W-1:0] age_q;
  logic                   clear;

  assign clear = (age_q == {DEP_CLEAR_W{1'b1}});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      age_q <= age_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= '0;
    end else if (clear) begin
      table_q <= '0;
    end else if (train_i) begin
      table_q[train_index_i] <= 1'b1;
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      lookup_flagged_o[s] = table_q[lookup_index_i[s]];
    end
  end

endmodule

// Unsigned multiplier: a carry-save tree of the partial products and a prefix add.
module enc_fpu_multiplier
  import enc_fpu_pkg::*;
#(
  parameter int unsigned A_W = 53,
  parameter int unsigned B_W = 27
) (
  input  logic [    A_W-1:0] a_i,
  input  logic [    B_W-1:0] b_i,
  output logic [A_W+B_W-1:0] product_o
);

  localparam int unsigned P_W = A_W + B_W;

  // Rows left after a number of carry-save levels, each taking three rows to two
  function automatic int unsigned rows_after(int unsigned levels);
    int unsigned count;
    count = B_W;
    for (int unsigned l = 0; l < levels; l++) begin
      count = (count / 3) * 2 + (count % 3);
    end
    return count;
  endfunction

  function automatic int unsigned levels_needed();
    int unsigned levels;
    levels = 0;
    while (rows_after(
        levels
    ) > 2) begin
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned LEVELS = levels_needed();

  typedef logic [P_W-1:0] row_t;

  // verilator lint_off UNUSEDSIGNAL
  // Rows beyond the count of a level are tied off and never read
  row_t tree[LEVELS+1][B_W]  /* verilator split_var */;
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // PARTIAL PRODUCTS
  // ==========================================================================
  for (genvar i = 0; i < B_W; i++) begin : g_partial
    assign tree[0][i] = b_i[i] ? (row_t'(a_i) << i) : '0;
  end

  // ==========================================================================
  // CARRY-SAVE LEVELS
  // ==========================================================================
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned COUNT = rows_after(level);
    localparam int unsigned GROUPS = COUNT / 3;
    localparam int unsigned NEXT = rows_after(level + 1);

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      row_t x;
      row_t y;
      row_t z;
      assign x = tree[level][3*g];
      assign y = tree[level][3*g+1];
      assign z = tree[level][3*g+2];
      assign tree[level+1][2*g] = x ^ y ^ z;
      assign tree[level+1][2*g+1] = ((x & y) | (x & z) | (y & z)) << 1;
    end

    for (genvar r = 3 * GROUPS; r < COUNT; r++) begin : g_pass
      assign tree[level+1][2*GROUPS+r-3*GROUPS] = tree[level][r];
    end

    for (genvar r = NEXT; r < B_W; r++) begin : g_unused
      assign tree[level+1][r] = '0;
    end
  end

  // ==========================================================================
  // FINAL ADD
  // ==========================================================================
  assign product_o = P_W'(prefix_add(add_t'(tree[LEVELS][0]), add_t'(tree[LEVELS][1]), 1'b0));

endmodule

// Normalizing and rounding of an integer into single or double format, in WB.
module enc_fpu_int_round
  import enc_pkg::*;
  import enc_fpu_pkg::*;
(
  // verilator lint_off UNUSEDSIGNAL
  // The valid bit selects this result in the parent
  input  int_round_t       int_round_i,
  // verilator lint_on UNUSEDSIGNAL
  input  xlen_t            inverted_i,   // the integer, inverted when negative
  output xlen_t            result_o,
  output logic       [4:0] fflags_o
);

  localparam int unsigned KEEP_S = 24;

  xlen_t             magnitude;
  xlen_t             normalized;
  logic  [SIG_W-1:0] kept;
  logic              kept_ones;
  logic              guard;
  logic              rest;
  logic              increment;
  logic  [SIG_W-2:0] kept_plus;
  logic  [SIG_W-2:0] sum;
  logic              carry;
  logic  [     10:0] exponent_base;
  logic  [     10:0] exponent;

  assign magnitude = XLEN'(prefix_add(add_t'(inverted_i), '0, int_round_i.sign));

  // An integer never reaches the subnormal or the overflow range
  // Shifter by levels, each copy of the count serving half of the bits
  always_comb begin
    normalized = magnitude;
    for (int level = 0; level < 6; level++) begin
      for (int i = XLEN - 1; i >= 0; i--) begin
        if (int_round_i.shift[(INT_SHIFT_COPIES*i)/XLEN][level]) begin
          normalized[i] = (i >= (1 << level)) ? normalized[i-(1<<level)] : 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (int_round_i.is_double) begin
      kept      = normalized[XLEN-1-:SIG_W];
      kept_ones = (normalized[XLEN-1-:SIG_W] == '1);
      guard     = normalized[XLEN-SIG_W-1];
      rest      = (normalized[XLEN-SIG_W-2:0] != '0);
    end else begin
      kept      = SIG_W'(normalized[XLEN-1-:KEEP_S]);
      kept_ones = (normalized[XLEN-1-:KEEP_S] == '1);
      guard     = normalized[XLEN-KEEP_S-1];
      rest      = (normalized[XLEN-KEEP_S-2:0] != '0);
    end
  end

  // The incremented value and both exponents are formed beside the rounding
  // decision, which only selects
  assign increment = round_up(int_round_i.rm, int_round_i.sign, kept[0], guard, rest);
  assign kept_plus = (SIG_W - 1)'(prefix_add(add_t'(kept), '0, 1'b1));
  assign sum = increment ? kept_plus : kept[SIG_W-2:0];
  assign carry = increment && kept_ones;
  assign exponent_base = 11'(XLEN - 1) - 11'(int_round_i.shift[0])
                       + (int_round_i.is_double ? 11'(BIAS_D) : 11'(BIAS_S));
  assign exponent = carry ? exponent_base + 11'd1 : exponent_base;

  always_comb begin
    if (int_round_i.is_zero) begin
      result_o = int_round_i.is_double ? '0 : 64'hFFFF_FFFF_0000_0000;
    end else if (int_round_i.is_double) begin
      result_o = {int_round_i.sign, exponent, sum[SIG_W-2:0]};
    end else begin
      result_o = {32'hFFFF_FFFF, int_round_i.sign, exponent[7:0], sum[KEEP_S-2:0]};
    end
    fflags_o          = '0;
    fflags_o[FLAG_NX] = guard || rest;
  end

endmodule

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

  // The increment moves the leading one up a place only when it carries
  // through every bit below it, and then the sum shares no bit with the
  // inverted value
  xlen_t             magnitude;
  logic              shift_back;
  xlen_t             normalized;
  logic  [SIG_W-1:0] kept;
  logic              guard;
  logic              rest;
  logic  [  SIG_W:0] sum;
  logic              carry;
  logic  [     10:0] exponent;

  assign magnitude  = XLEN'(prefix_add(add_t'(inverted_i), '0, int_round_i.sign));
  assign shift_back = int_round_i.sign && ((magnitude & inverted_i) == '0);

  // An integer never reaches the subnormal or the overflow range
  assign normalized = magnitude << (int_round_i.shift - lzc_t'(shift_back));

  always_comb begin
    if (int_round_i.is_double) begin
      kept  = normalized[XLEN-1-:SIG_W];
      guard = normalized[XLEN-SIG_W-1];
      rest  = (normalized[XLEN-SIG_W-2:0] != '0);
    end else begin
      kept  = SIG_W'(normalized[XLEN-1-:KEEP_S]);
      guard = normalized[XLEN-KEEP_S-1];
      rest  = (normalized[XLEN-KEEP_S-2:0] != '0);
    end
  end

  assign sum = (SIG_W + 1)'(prefix_add(
      add_t'(kept), '0, round_up(int_round_i.rm, int_round_i.sign, kept[0], guard, rest)
  ));
  assign carry = int_round_i.is_double ? sum[SIG_W] : sum[KEEP_S];
  assign exponent = 11'(XLEN - 1) - 11'(int_round_i.shift) + 11'(shift_back) + 11'(carry)
                  + (int_round_i.is_double ? 11'(BIAS_D) : 11'(BIAS_S));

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

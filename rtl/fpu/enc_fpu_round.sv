// Rounding and packing of a normalized result into single or double format.
module enc_fpu_round
  import enc_pkg::*;
  import enc_fpu_pkg::*;
(
  input logic double_i,
  input round_mode_e rm_i,
  input logic sign_i,
  input fp_exp_t exponent_i,  // biased, of significand bit 63
  input logic [ROUND_SHIFT_COPIES-1:0][6:0] shift_i,  // copies of denormal_shift(exponent_i)
  input logic [ROUND_W-1:0] significand_i,  // bit 63 set, unless far below the normal range
  input logic sticky_i,  // nonzero bits below the significand
  output xlen_t result_o,
  output logic [4:0] fflags_o
);

  localparam int unsigned KEEP_D = SIG_W;
  localparam int unsigned KEEP_S = 24;
  localparam int unsigned GUARD_D = ROUND_W - KEEP_D - 1;
  localparam int unsigned GUARD_S = ROUND_W - KEEP_S - 1;

  // ==========================================================================
  // DENORMALIZE
  // ==========================================================================
  logic                    tiny_range;
  logic    [2*ROUND_W-1:0] shifted;
  logic    [  ROUND_W-1:0] work;
  logic                    work_sticky;
  fp_exp_t                 work_exponent;

  assign tiny_range = (exponent_i < fp_exp_t'(1));
  // Shifter by levels, each copy of the shift serving a run of adjacent bits
  always_comb begin
    shifted = {significand_i, ROUND_W'(0)};
    for (int level = 0; level < 7; level++) begin
      for (int i = 0; i < 2 * ROUND_W; i++) begin
        if (shift_i[(ROUND_SHIFT_COPIES*i)/(2*ROUND_W)][level]) begin
          shifted[i] = (i + (1 << level) < 2 * ROUND_W) ? shifted[i+(1<<level)] : 1'b0;
        end
      end
    end
  end
  assign work = shifted[2*ROUND_W-1:ROUND_W];
  assign work_sticky = sticky_i || (shifted[ROUND_W-1:0] != '0);
  assign work_exponent = tiny_range ? fp_exp_t'(1) : exponent_i;

  // ==========================================================================
  // ROUND
  // ==========================================================================
  logic    [KEEP_D-1:0] kept;
  logic                 guard;
  logic                 rest;
  logic                 inexact;
  logic                 increment;
  logic    [  KEEP_D:0] kept_plus;
  logic                 kept_ones;
  logic    [  KEEP_D:0] rounded;
  logic                 carry;
  logic                 hidden;
  fp_exp_t              exponent_plus;
  logic    [      10:0] final_exponent;
  logic    [KEEP_D-2:0] fraction;

  always_comb begin
    if (double_i) begin
      kept      = work[ROUND_W-1-:KEEP_D];
      guard     = work[GUARD_D];
      rest      = (work[GUARD_D-1:0] != '0) || work_sticky;
      kept_ones = (work[ROUND_W-1-:KEEP_D] == '1);
    end else begin
      kept      = KEEP_D'(work[ROUND_W-1-:KEEP_S]);
      guard     = work[GUARD_S];
      rest      = (work[GUARD_S-1:0] != '0) || work_sticky;
      kept_ones = (work[ROUND_W-1-:KEEP_S] == '1);
    end
  end

  // The incremented value, the carry out and the exponent are formed beside
  // the rounding decision, which then only selects
  assign inexact = guard || rest;
  assign increment = round_up(rm_i, sign_i, kept[0], guard, rest);
  assign kept_plus = (KEEP_D + 1)'(prefix_add(add_t'(kept), '0, 1'b1));
  assign rounded = increment ? kept_plus : {1'b0, kept};
  assign carry = increment && kept_ones;
  assign hidden = carry || (double_i ? rounded[KEEP_D-1] : rounded[KEEP_S-1]);
  assign exponent_plus = work_exponent + fp_exp_t'(1);
  assign final_exponent = carry ? exponent_plus[10:0] : work_exponent[10:0];

  // A carry leaves the fraction all zero, so it needs no shift
  always_comb begin
    fraction = rounded[KEEP_D-2:0];
    if (!double_i) begin
      fraction = (KEEP_D - 1)'(rounded[KEEP_S-2:0]);
    end
  end

  // ==========================================================================
  // TININESS AFTER ROUNDING
  // ==========================================================================
  // Only an exponent of zero can round up into the normal range, so the
  // unbounded rounding is checked on the unshifted significand for that case
  logic unbounded_carry;
  logic tiny;

  always_comb begin
    logic [KEEP_D-1:0] kept_unbounded;
    logic              guard_unbounded;
    logic              rest_unbounded;
    logic              ones;
    if (double_i) begin
      kept_unbounded  = significand_i[ROUND_W-1-:KEEP_D];
      guard_unbounded = significand_i[GUARD_D];
      rest_unbounded  = (significand_i[GUARD_D-1:0] != '0) || sticky_i;
      ones            = (kept_unbounded == '1);
    end else begin
      kept_unbounded  = KEEP_D'(significand_i[ROUND_W-1-:KEEP_S]);
      guard_unbounded = significand_i[GUARD_S];
      rest_unbounded  = (significand_i[GUARD_S-1:0] != '0) || sticky_i;
      ones            = (kept_unbounded[KEEP_S-1:0] == '1);
    end
    unbounded_carry = ones &&
        round_up(rm_i, sign_i, kept_unbounded[0], guard_unbounded, rest_unbounded);
  end

  assign tiny = tiny_range && !((exponent_i == fp_exp_t'(0)) && unbounded_carry);

  // ==========================================================================
  // PACK
  // ==========================================================================
  logic    overflow;
  logic    to_infinity;
  fp_exp_t exponent_max;

  assign exponent_max = double_i ? fp_exp_t'(2047) : fp_exp_t'(255);
  assign overflow = carry ? (exponent_plus >= exponent_max) : (work_exponent >= exponent_max);
  assign to_infinity = (rm_i == RM_RNE) || (rm_i == RM_RMM)
                    || ((rm_i == RM_RUP) && !sign_i) || ((rm_i == RM_RDN) && sign_i);

  always_comb begin
    logic [10:0] exponent_field;
    logic [51:0] fraction_field;
    exponent_field = hidden ? final_exponent : 11'd0;
    fraction_field = fraction;
    fflags_o = '0;
    fflags_o[FLAG_NX] = inexact;
    fflags_o[FLAG_UF] = tiny && inexact;
    if (overflow) begin
      fflags_o[FLAG_OF] = 1'b1;
      fflags_o[FLAG_NX] = 1'b1;
      if (to_infinity) begin
        exponent_field = '1;
        fraction_field = '0;
      end else begin
        exponent_field = 11'h7FE;
        fraction_field = '1;
      end
    end
    if (double_i) begin
      result_o = {sign_i, exponent_field, fraction_field};
    end else begin
      result_o = {32'hFFFF_FFFF, sign_i, exponent_field[7:0], fraction_field[22:0]};
    end
  end

endmodule

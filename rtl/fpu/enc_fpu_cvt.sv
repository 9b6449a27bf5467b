// Conversions between the FP formats and between integers and FP, in the short pipe.
module enc_fpu_cvt
  import enc_pkg::*;
  import enc_fpu_pkg::*;
(
  input  fp_op_e            op_i,
  input  logic              double_i,         // destination format
  input  logic        [2:0] to_int_double_i,  // copies of double_i for FP to integer
  input  round_mode_e       rm_i,
  input  xlen_t             src_i,            // FP register value
  input  xlen_t             int_operand_i,    // integer source from the FXU
  output xlen_t             result_o,
  output logic        [4:0] fflags_o,
  output logic              supported_o,
  output int_round_t        int_round_o,      // E1 half of an integer to FP conversion
  output fp_round_t         fp_round_o        // double to single, rounded in WB
);

  logic to_int;
  logic from_int;
  logic word;
  logic unsigned_op;

  always_comb begin
    to_int      = op_i inside {FP_FCVT_W_F, FP_FCVT_WU_F, FP_FCVT_L_F, FP_FCVT_LU_F};
    from_int    = op_i inside {FP_FCVT_F_W, FP_FCVT_F_WU, FP_FCVT_F_L, FP_FCVT_F_LU};
    word        = op_i inside {FP_FCVT_W_F, FP_FCVT_WU_F, FP_FCVT_F_W, FP_FCVT_F_WU};
    unsigned_op = op_i inside {FP_FCVT_WU_F, FP_FCVT_LU_F, FP_FCVT_F_WU, FP_FCVT_F_LU};
    supported_o = to_int || from_int || (op_i == FP_FCVT_F_F);
  end

  // The datapaths take the fields of a single value without the NaN-box
  // check, which only marks an unboxed value as the canonical NaN
  function automatic fp_value_t unpack_late_box(xlen_t value, logic double);
    fp_value_t f;
    f = unpack({double ? value[63:32] : 32'hFFFF_FFFF, value[31:0]}, double);
    if (!double && (value[63:32] != '1)) begin
      f.is_zero = 1'b0;
      f.is_inf  = 1'b0;
      f.is_nan  = 1'b1;
      f.is_snan = 1'b0;
    end
    return f;
  endfunction

  // ==========================================================================
  // FP RESULTS: BETWEEN FORMATS AND FROM INTEGERS
  // ==========================================================================
  // verilator lint_off UNUSEDSIGNAL
  // Each view of the source supplies only some of its fields
  fp_value_t       source;
  fp_value_t       single_source;
  fp_value_t       double_source;
  fp_value_t       widened;
  // verilator lint_on UNUSEDSIGNAL
  xlen_t           integer_value;
  logic            integer_negative;
  xlen_t           integer_inverted;
  logic      [5:0] integer_shift;  // a zero integer is flagged apart
  xlen_t           widened_result;

  // Each direction unpacks its source in a fixed format, so the format bit
  // only selects the classes and the result
  assign single_source = unpack_late_box(src_i, 1'b0);
  assign double_source = unpack(src_i, 1'b1);
  assign source = double_i ? single_source : double_source;

  // Single to double is exact, so it only normalizes a subnormal. Double to
  // single rounds, and a subnormal double is far below the single range.
  assign widened = normalize(single_source);
  assign widened_result = {
    widened.sign, 11'(widened.exponent + fp_exp_t'(BIAS_D)), widened.significand[SIG_W-2:0]
  };

  // Double to single is rounded in WB, by the rounding of the FMA results.
  // The significand travels in the result.
  always_comb begin
    fp_round_o = '0;
    fp_round_o.valid     = (op_i == FP_FCVT_F_F) && !double_i
                        && !(source.is_nan || source.is_inf || source.is_zero);
    fp_round_o.is_double = 1'b0;
    fp_round_o.rm = rm_i;
    fp_round_o.sign = double_source.sign;
    fp_round_o.exponent = double_source.exponent + fp_exp_t'(BIAS_S);
    fp_round_o.shift = {
        ROUND_SHIFT_COPIES{denormal_shift(double_source.exponent + fp_exp_t'(BIAS_S))}};
    fp_round_o.sticky = 1'b0;
  end

  always_comb begin
    integer_value = int_operand_i;
    if (word) begin
      integer_value = unsigned_op ? {32'd0, int_operand_i[31:0]}
                                  : {{32{int_operand_i[31]}}, int_operand_i[31:0]};
    end
  end

  // The integer operand arrives late in E1, so only its inverted form and
  // the leading zeros of that are found here. The increment of a negative
  // value, the shift and the rounding follow in WB.
  // The increment of a negative value moves the leading one up a place
  // exactly when it carries through every bit below it, that is when the
  // inverted value is a run of ones at the bottom
  logic integer_carries;

  assign integer_negative = !unsigned_op && integer_value[XLEN-1];
  assign integer_inverted = integer_value ^ {XLEN{integer_negative}};
  assign integer_carries = integer_negative
                        && (((integer_inverted >> 1) & ~integer_inverted) == '0);
  assign integer_shift = 6'(leading_zeros(
      {integer_inverted, 1'b1, (LZC_W - XLEN - 1)'(0)}
  ) - lzc_t'(integer_carries));

  always_comb begin
    int_round_o           = '0;
    int_round_o.valid     = from_int;
    int_round_o.is_double = double_i;
    int_round_o.rm        = rm_i;
    int_round_o.sign      = integer_negative;
    int_round_o.is_zero   = (integer_value == '0);
    int_round_o.shift     = {INT_SHIFT_COPIES{integer_shift}};
  end

  xlen_t       float_result;
  logic  [4:0] float_fflags;

  always_comb begin
    float_result = double_i ? widened_result : {double_source.significand, (ROUND_W - SIG_W)'(0)};
    float_fflags = '0;
    if (from_int) begin
      float_result = integer_inverted;
      float_fflags = '0;
    end else if (source.is_nan) begin
      float_result          = double_i ? CANONICAL_NAN_D : CANONICAL_NAN_S;
      float_fflags          = '0;
      float_fflags[FLAG_NV] = source.is_snan;
    end else if (source.is_inf || source.is_zero) begin
      float_result = double_i ? {source.sign, source.is_inf ? 11'h7FF : 11'h000, 52'd0}
                              : {32'hFFFF_FFFF, source.sign, source.is_inf ? 8'hFF : 8'h00, 23'd0};
      float_fflags = '0;
    end
  end

  // ==========================================================================
  // INTEGER RESULTS
  // ==========================================================================
  // verilator lint_off UNUSEDSIGNAL
  // Each view supplies some fields, and infinities fall out of the range check
  fp_value_t            value;  // sign and classes
  fp_value_t            significand_view;
  // verilator lint_on UNUSEDSIGNAL
  fp_exp_t              int_exponent;  // unbiased
  logic      [XLEN-1:0] integer_part;
  logic                 guard;
  logic                 rest;
  logic                 invalid;
  xlen_t                int_result;
  logic      [     4:0] int_fflags;

  // Each view selects between the two fixed-format unpacks with its own copy
  // of the format, so the format bit passes one mux and no exponent adder
  assign value = to_int_double_i[0] ? double_source : single_source;
  assign significand_view = to_int_double_i[2] ? double_source : single_source;

  // The exponent skips the correction of a subnormal, which stays below one
  // half either way, to keep the zero test of the field off the path
  assign int_exponent = to_int_double_i[1] ? fp_exp_t'({3'b000, src_i[62:52]}) - fp_exp_t'(BIAS_D)
                                           : fp_exp_t'({6'b000000, src_i[30:23]}) - fp_exp_t'(BIAS_S);

  // Place the leading bit at 2^exponent and keep the integer bits
  always_comb begin
    integer_part = '0;
    if (int_exponent >= fp_exp_t'(0) && int_exponent <= fp_exp_t'(XLEN - 1)) begin
      integer_part = {significand_view.significand, (XLEN - SIG_W)'(0)} >> (6'(XLEN - 1) - int_exponent[5:0]);
    end
  end

  // The rounding bits come straight from the significand, beside the shift
  logic lsb;

  always_comb begin
    fp_exp_t exponent;
    exponent = int_exponent;
    lsb      = 1'b0;
    guard    = 1'b0;
    rest     = 1'b0;
    for (int k = 0; k < SIG_W; k++) begin
      lsb   = lsb || (significand_view.significand[k] && (exponent == fp_exp_t'(SIG_W - 1 - k)));
      guard = guard || (significand_view.significand[k] && (exponent == fp_exp_t'(SIG_W - 2 - k)));
      rest  = rest || (significand_view.significand[k] && (exponent < fp_exp_t'(SIG_W - 2 - k)));
    end
  end

  // The range is checked on the exponent and the significand, beside the
  // shift and the add. A 53-bit significand never fills 63 or 64 integer
  // bits, so only the word limits look at the increment with the ones below.
  // A negative result adds the complement of the increment to the inverted
  // value. Both outcomes of the rounding decision are formed in full,
  // saturation included, and the decision selects.
  function automatic logic out_of_range(fp_op_e op, logic sign, fp_exp_t exponent,
                                        fp_sig_t significand, logic increment);
    logic word_high;   // 2^32 or more
    logic word_top;    // leading bit 31
    logic word_below;  // leading bit 30
    logic long_top;    // leading bit 63
    word_high  = exponent >= fp_exp_t'(32);
    word_top   = exponent == fp_exp_t'(31);
    word_below = exponent == fp_exp_t'(30);
    long_top   = exponent == fp_exp_t'(63);
    unique case (op)
      FP_FCVT_W_F: begin
        if (sign) begin
          return word_high || (word_top && ((significand[SIG_W-2:SIG_W-32] != '0) || increment));
        end
        return word_high || word_top
            || (word_below && (significand[SIG_W-1:SIG_W-31] == '1) && increment);
      end
      FP_FCVT_WU_F: begin
        if (sign) begin
          return (exponent >= fp_exp_t'(0)) || increment;
        end
        return word_high || (word_top && (significand[SIG_W-1:SIG_W-32] == '1) && increment);
      end
      FP_FCVT_L_F: begin
        if (sign) begin
          return long_top && ((significand[SIG_W-2:0] != '0) || increment);
        end
        return long_top;
      end
      default: return sign && ((exponent >= fp_exp_t'(0)) || increment);
    endcase
  endfunction

  // NaN converts like positive overflow
  function automatic xlen_t saturated(fp_op_e op, logic high);
    unique case (op)
      FP_FCVT_W_F:  return high ? 64'h0000_0000_7FFF_FFFF : 64'hFFFF_FFFF_8000_0000;
      FP_FCVT_WU_F: return high ? 64'hFFFF_FFFF_FFFF_FFFF : 64'h0;
      FP_FCVT_L_F:  return high ? 64'h7FFF_FFFF_FFFF_FFFF : 64'h8000_0000_0000_0000;
      default:      return high ? 64'hFFFF_FFFF_FFFF_FFFF : 64'h0;
    endcase
  endfunction

  logic  increment;
  xlen_t signed_base;
  xlen_t signed_plus;

  assign increment   = round_up(rm_i, value.sign, lsb, guard, rest);
  assign signed_base = integer_part ^ {XLEN{value.sign}};
  assign signed_plus = XLEN'(prefix_add(add_t'(signed_base), '0, 1'b1));

  always_comb begin
    logic  [1:0] outcome_invalid;
    xlen_t [1:0] outcome_result;
    logic        beyond;
    logic        high;
    xlen_t       sum;
    beyond = value.is_nan || (int_exponent > fp_exp_t'(XLEN - 1));
    high   = value.is_nan || !value.sign;
    for (int up = 0; up < 2; up++) begin
      sum = ((up == 1) ^ value.sign) ? signed_plus : signed_base;
      outcome_invalid[up] = beyond || out_of_range(
          op_i, value.sign, int_exponent, significand_view.significand, up == 1
      );
      outcome_result[up] = outcome_invalid[up] ?
          saturated(op_i, high) : (word ? {{32{sum[31]}}, sum[31:0]} : sum);
    end
    invalid             = outcome_invalid[increment];
    int_result          = outcome_result[increment];
    int_fflags          = '0;
    int_fflags[FLAG_NV] = invalid;
    int_fflags[FLAG_NX] = !invalid && (guard || rest);
  end

  assign result_o = to_int ? int_result : float_result;
  assign fflags_o = to_int ? int_fflags : float_fflags;

endmodule

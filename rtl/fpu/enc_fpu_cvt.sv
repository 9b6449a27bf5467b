// Conversions between the FP formats and between integers and FP, in one cycle.
module enc_fpu_cvt
  import enc_pkg::*;
  import enc_fpu_pkg::*;
(
    input  fp_op_e            op_i,
    input  logic              double_i,       // destination format, or source for FP to integer
    input  round_mode_e       rm_i,
    input  xlen_t             src_i,          // FP register value
    input  xlen_t             int_operand_i,  // integer source from the FXU
    output xlen_t             result_o,
    output logic        [4:0] fflags_o,
    output logic              supported_o,
    output int_round_t        int_round_o     // E1 half of an integer to FP conversion
);

  localparam int unsigned FIX_W = 2 * XLEN;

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

  // ==========================================================================
  // FP RESULTS: BETWEEN FORMATS AND FROM INTEGERS
  // ==========================================================================
  fp_value_t       source;
  xlen_t           integer_value;
  logic            integer_negative;
  xlen_t           integer_magnitude;
  lzc_t            integer_shift;
  xlen_t           rounded;
  logic      [4:0] rounded_fflags;

  assign source = normalize(unpack(src_i, !double_i));

  always_comb begin
    integer_value = int_operand_i;
    if (word) begin
      integer_value = unsigned_op ? {32'd0, int_operand_i[31:0]}
                                  : {{32{int_operand_i[31]}}, int_operand_i[31:0]};
    end
  end

  assign integer_negative = !unsigned_op && integer_value[XLEN-1];
  assign integer_magnitude = integer_negative ? (~integer_value + 1'b1) : integer_value;
  assign integer_shift = leading_zeros({integer_magnitude, 1'b1, (LZC_W - XLEN - 1)'(0)});

  enc_fpu_round u_round (
      .double_i     (double_i),
      .rm_i         (rm_i),
      .sign_i       (source.sign),
      .exponent_i   (source.exponent + bias_of(double_i)),
      .significand_i({source.significand, (ROUND_W - SIG_W)'(0)}),
      .sticky_i     (1'b0),
      .result_o     (rounded),
      .fflags_o     (rounded_fflags)
  );

  // The integer operand arrives late in E1, so only the magnitude and its
  // leading zeros are found here. The shift and rounding follow in WB.
  always_comb begin
    int_round_o           = '0;
    int_round_o.valid     = from_int;
    int_round_o.is_double = double_i;
    int_round_o.rm        = rm_i;
    int_round_o.sign      = integer_negative;
    int_round_o.is_zero   = (integer_magnitude == '0);
    int_round_o.shift     = integer_shift;
  end

  xlen_t       float_result;
  logic  [4:0] float_fflags;

  always_comb begin
    float_result = rounded;
    float_fflags = rounded_fflags;
    if (from_int) begin
      float_result = integer_magnitude;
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
  // Infinities fall out of the exponent range check
  fp_value_t             value;
  // verilator lint_on UNUSEDSIGNAL
  logic      [FIX_W-1:0] fixed;
  logic      [ XLEN-1:0] integer_part;
  logic                  guard;
  logic                  rest;
  logic      [   XLEN:0] magnitude;
  logic                  too_large;
  logic                  invalid;
  xlen_t                 int_result;
  logic      [      4:0] int_fflags;

  assign value = unpack(src_i, double_i);

  // Place the leading bit at 2^exponent in a 64.64 fixed-point value
  always_comb begin
    fixed = '0;
    if (value.exponent >= fp_exp_t'(-1) && value.exponent <= fp_exp_t'(XLEN - 1)) begin
      fixed = {value.significand, (FIX_W - SIG_W)'(0)} >> (7'(XLEN - 1) - value.exponent[6:0]);
    end
    integer_part = fixed[FIX_W-1:XLEN];
    guard        = fixed[XLEN-1];
    rest         = (fixed[XLEN-2:0] != '0) || ((value.exponent < fp_exp_t'(-1)) && !value.is_zero);
  end

  assign magnitude = {1'b0, integer_part} + (XLEN + 1)'(round_up(
      rm_i, value.sign, integer_part[0], guard, rest
  ));

  always_comb begin
    unique case (op_i)
      FP_FCVT_W_F:
      too_large = value.sign ? (magnitude > 65'h8000_0000) : (magnitude > 65'h7FFF_FFFF);
      FP_FCVT_WU_F: too_large = value.sign ? (magnitude != '0) : (magnitude > 65'hFFFF_FFFF);
      FP_FCVT_L_F:
      too_large = value.sign ? (magnitude > 65'h0_8000_0000_0000_0000)
                             : (magnitude > 65'h0_7FFF_FFFF_FFFF_FFFF);
      default: too_large = value.sign ? (magnitude != '0) : magnitude[XLEN];
    endcase
  end

  assign invalid = value.is_nan || (value.exponent > fp_exp_t'(XLEN - 1)) || too_large;

  // NaN converts like positive overflow
  always_comb begin
    logic  high;
    xlen_t signed_result;
    high          = value.is_nan || !value.sign;
    signed_result = value.sign ? (~magnitude[XLEN-1:0] + 1'b1) : magnitude[XLEN-1:0];
    int_fflags    = '0;
    if (invalid) begin
      int_fflags[FLAG_NV] = 1'b1;
      unique case (op_i)
        FP_FCVT_W_F:  int_result = high ? 64'h0000_0000_7FFF_FFFF : 64'hFFFF_FFFF_8000_0000;
        FP_FCVT_WU_F: int_result = high ? 64'hFFFF_FFFF_FFFF_FFFF : 64'h0;
        FP_FCVT_L_F:  int_result = high ? 64'h7FFF_FFFF_FFFF_FFFF : 64'h8000_0000_0000_0000;
        default:      int_result = high ? 64'hFFFF_FFFF_FFFF_FFFF : 64'h0;
      endcase
    end else begin
      int_fflags[FLAG_NX] = guard || rest;
      int_result          = word ? {{32{signed_result[31]}}, signed_result[31:0]} : signed_result;
    end
  end

  assign result_o = to_int ? int_result : float_result;
  assign fflags_o = to_int ? int_fflags : float_fflags;

endmodule

// Internal number format and helpers shared by the FPU datapaths.
package enc_fpu_pkg;

  import enc_pkg::*;

  // ==========================================================================
  // WIDTHS AND CONSTANTS
  // ==========================================================================
  localparam int unsigned SIG_W = 53;  // double significand with the hidden bit
  localparam int unsigned EXP_W = 14;  // signed exponent, wide enough for products
  localparam int unsigned ROUND_W = 64;  // significand handed to rounding
  localparam int unsigned LZC_W = 256;  // width of the shared leading-zero tree
  localparam int unsigned LZC_COUNT_W = 9;
  localparam int unsigned ADD_W = 256;  // width of the shared prefix adder
  localparam int unsigned ADD_LEVELS = 8;

  localparam int unsigned BIAS_S = 127;
  localparam int unsigned BIAS_D = 1023;
  localparam int unsigned PAD_S = 29;  // zero bits below a single significand

  localparam xlen_t CANONICAL_NAN_S = 64'hFFFF_FFFF_7FC0_0000;
  localparam xlen_t CANONICAL_NAN_D = 64'h7FF8_0000_0000_0000;

  // fflags bit positions
  localparam int unsigned FLAG_NX = 0;
  localparam int unsigned FLAG_UF = 1;
  localparam int unsigned FLAG_OF = 2;
  localparam int unsigned FLAG_DZ = 3;
  localparam int unsigned FLAG_NV = 4;

  typedef enum logic [2:0] {
    RM_RNE = 3'd0,
    RM_RTZ = 3'd1,
    RM_RDN = 3'd2,
    RM_RUP = 3'd3,
    RM_RMM = 3'd4,
    RM_DYN = 3'd7
  } round_mode_e;

  typedef logic signed [EXP_W-1:0] fp_exp_t;
  typedef logic [SIG_W-1:0] fp_sig_t;
  typedef logic [LZC_COUNT_W-1:0] lzc_t;
  typedef logic [ADD_W-1:0] add_t;

  // Operand in the common format. A single value keeps its 24 significant
  // bits at the top of the significand. The leading significand bit has the
  // weight 2^exponent. It is zero for a subnormal until normalized.
  typedef struct packed {
    logic    sign;
    fp_exp_t exponent;
    fp_sig_t significand;
    logic    is_zero;
    logic    is_inf;
    logic    is_nan;
    logic    is_snan;
  } fp_value_t;

  // Integer converted to FP: the inverted value of a negative integer and the
  // leading zeros of its magnitude come from E1, the rest is done in WB. A
  // zero integer is flagged, so the count needs only six bits.
  localparam int unsigned INT_SHIFT_COPIES = 2;

  typedef struct packed {
    logic                             valid;
    logic                             is_double;
    round_mode_e                      rm;
    logic                             sign;
    logic                             is_zero;
    logic [INT_SHIFT_COPIES-1:0][5:0] shift;      // copies of the leading zeros of the magnitude
  } int_round_t;

  // Normalized FMA result, rounded in WB. The significand travels in the
  // data field of the WB register. The denormalizing shift drives every mux
  // of its shifter, so it is held in several copies.
  localparam int unsigned ROUND_SHIFT_COPIES = 8;

  typedef struct packed {
    logic                               valid;
    logic                               is_double;
    round_mode_e                        rm;
    logic                               sign;
    fp_exp_t                            exponent;   // biased, of significand bit 63
    logic [ROUND_SHIFT_COPIES-1:0][6:0] shift;      // copies of denormal_shift
    logic                               sticky;
  } fp_round_t;

  // FMA operation, decoded in RF
  typedef struct packed {
    logic mul_only;
    logic add_only;        // src1 * 1 + src2
    logic negate_product;
    logic negate_addend;
  } fma_op_t;

  // Identity of an op held past its issue pipe
  typedef struct packed {
    gct_tag_t          gct;
    logic [SLOT_W-1:0] slot;
    preg_t             pdst;
  } fpu_tag_t;

  // ==========================================================================
  // HELPERS
  // ==========================================================================
  // verilator lint_off UNUSEDSIGNAL
  // Only the tag, slot and valid of the redirect take part in the compare
  function automatic logic op_younger(gct_tag_t gct, logic [SLOT_W-1:0] slot, redirect_t redirect);
    return redirect.valid &&
        (gct_older(redirect.gct, gct) || ((gct == redirect.gct) && (slot > redirect.slot)));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic fp_exp_t bias_of(logic double);
    return double ? fp_exp_t'(BIAS_D) : fp_exp_t'(BIAS_S);
  endfunction

  // A single-precision operand that is not NaN-boxed reads as the canonical NaN
  function automatic fp_value_t unpack(xlen_t value, logic double);
    fp_value_t        f;
    logic      [31:0] single;
    logic             exp_ones;
    logic             exp_zero;
    logic             mant_zero;
    logic             quiet;
    single = (value[63:32] == '1) ? value[31:0] : CANONICAL_NAN_S[31:0];
    if (double) begin
      f.sign        = value[63];
      exp_ones      = (value[62:52] == '1);
      exp_zero      = (value[62:52] == '0);
      mant_zero     = (value[51:0] == '0);
      quiet         = value[51];
      f.significand = {!exp_zero, value[51:0]};
      f.exponent    = fp_exp_t'({3'b000, value[62:52]}) + fp_exp_t'(exp_zero) - fp_exp_t'(BIAS_D);
    end else begin
      f.sign = single[31];
      exp_ones = (single[30:23] == '1);
      exp_zero = (single[30:23] == '0);
      mant_zero = (single[22:0] == '0);
      quiet = single[22];
      f.significand = {!exp_zero, single[22:0], PAD_S'(0)};
      f.exponent = fp_exp_t'({6'b000000, single[30:23]}) + fp_exp_t'(exp_zero) - fp_exp_t'(BIAS_S);
    end
    f.is_zero = exp_zero && mant_zero;
    f.is_inf  = exp_ones && mant_zero;
    f.is_nan  = exp_ones && !mant_zero;
    f.is_snan = f.is_nan && !quiet;
    return f;
  endfunction

  // Biased exponent field, a subnormal reading as one
  // verilator lint_off UNUSEDSIGNAL
  function automatic fp_exp_t biased_exponent(xlen_t value, logic double);
    if (double) begin
      return fp_exp_t'({value[62:53], value[52] || (value[62:52] == '0)});
    end
    return fp_exp_t'({value[30:24], value[23] || (value[30:23] == '0)});
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Significand taken without the NaN-box check. A datapath may use it where
  // an unboxed operand can only lead to a NaN result decided elsewhere.
  // verilator lint_off UNUSEDSIGNAL
  function automatic fp_sig_t raw_significand(xlen_t value, logic double);
    if (double) begin
      return {value[62:52] != '0, value[51:0]};
    end
    return {value[30:23] != '0, value[22:0], PAD_S'(0)};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Leading zeros from bit LZC_W-1, as a balanced tree of pairs
  function automatic lzc_t leading_zeros(logic [LZC_W-1:0] value);
    logic [LZC_W-1:0]                  all_zero;
    logic [LZC_W-1:0][LZC_COUNT_W-2:0] count;
    for (int i = 0; i < LZC_W; i++) begin
      all_zero[i] = !value[LZC_W-1-i];
      count[i]    = '0;
    end
    for (int level = 0; level < LZC_COUNT_W - 1; level++) begin
      for (int i = 0; i < (LZC_W >> (level + 1)); i++) begin
        count[i]    = all_zero[2*i] ? (count[2*i+1] | (LZC_COUNT_W - 1)'(1 << level)) : count[2*i];
        all_zero[i] = all_zero[2*i] && all_zero[2*i+1];
      end
    end
    return all_zero[0] ? lzc_t'(LZC_W) : {1'b0, count[0]};
  endfunction

  function automatic fma_op_t fma_op_of(fp_op_e op);
    fma_op_t decoded;
    decoded.mul_only       = (op == FP_FMUL);
    decoded.add_only       = (op == FP_FADD) || (op == FP_FSUB);
    decoded.negate_product = (op == FP_FNMSUB) || (op == FP_FNMADD);
    decoded.negate_addend  = (op == FP_FSUB) || (op == FP_FMSUB) || (op == FP_FNMADD);
    return decoded;
  endfunction

  // Sum of two operands and a carry-in through a Sklansky prefix tree. The
  // wide adders are written out this way so that their carry path stays
  // logarithmic at any synthesis effort. Unused upper bits are trimmed.
  function automatic add_t prefix_add(add_t a, add_t b, logic carry_in);
    add_t propagate;
    add_t group_generate;
    add_t group_propagate;
    add_t sum;
    propagate         = a ^ b;
    group_generate    = a & b;
    group_propagate   = propagate;
    group_generate[0] = group_generate[0] || (propagate[0] && carry_in);
    for (int level = 0; level < ADD_LEVELS; level++) begin
      for (int i = 0; i < ADD_W; i++) begin
        if (((i >> level) & 1) == 1) begin
          logic [ADD_LEVELS-1:0] j;
          j                  = ADD_LEVELS'(((i >> level) << level) - 1);
          group_generate[i]  = group_generate[i] || (group_propagate[i] && group_generate[j]);
          group_propagate[i] = group_propagate[i] && group_propagate[j];
        end
      end
    end
    sum = propagate ^ {group_generate[ADD_W-2:0], carry_in};
    return sum;
  endfunction

  // Shift the leading one of a subnormal significand up to the hidden bit
  function automatic fp_value_t normalize(fp_value_t f);
    fp_value_t n;
    lzc_t      shift;
    n     = f;
    shift = leading_zeros({f.significand, 1'b1, (LZC_W - SIG_W - 1)'(0)});
    if (!f.is_zero) begin
      n.significand = f.significand << shift;
      n.exponent    = f.exponent - fp_exp_t'(shift);
    end
    return n;
  endfunction

  // Right shift that brings a result below the normal range to exponent one.
  // The producers of a rounding find it, so that WB starts with the shift.
  localparam int unsigned DENORMAL_LIMIT = ROUND_W + 1;

  function automatic logic [6:0] denormal_shift(fp_exp_t exponent);
    fp_exp_t shift;
    shift = fp_exp_t'(1) - exponent;
    if (exponent >= fp_exp_t'(1)) begin
      return '0;
    end
    return (shift > fp_exp_t'(DENORMAL_LIMIT)) ? 7'(DENORMAL_LIMIT) : shift[6:0];
  endfunction

  function automatic logic round_up(round_mode_e rm, logic sign, logic lsb, logic guard,
                                    logic rest);
    logic up;
    unique case (rm)
      RM_RNE:  up = guard && (rest || lsb);
      RM_RDN:  up = sign && (guard || rest);
      RM_RUP:  up = !sign && (guard || rest);
      RM_RMM:  up = guard;
      default: up = 1'b0;
    endcase
    return up;
  endfunction

endpackage

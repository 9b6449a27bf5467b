// Fused multiply-add datapath in three execute stages, one op a cycle.
module enc_fpu_fma
  import enc_pkg::*;
  import enc_fpu_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              e1_valid_i,
    input  fp_op_e            e1_op_i,
    input  logic              e1_double_i,
    input  round_mode_e       e1_rm_i,
    input  xlen_t             e1_src_a_i,
    input  xlen_t             e1_src_b_i,
    input  xlen_t             e1_src_c_i,
    output xlen_t             e3_result_o,
    output logic        [4:0] e3_fflags_o
);

  localparam int unsigned PRODUCT_W = 2 * SIG_W;
  localparam int unsigned LOW_W = 27;  // multiplier bits of the low partial product
  localparam int unsigned HIGH_W = SIG_W - LOW_W;
  localparam int unsigned WINDOW_W = 3 * SIG_W + 4;  // addend, guard gap, product, two low bits
  localparam int unsigned ALIGN_W = WINDOW_W + SIG_W;
  localparam int unsigned ALIGN_MAX = ALIGN_W - 1;  // keeps the addend in the sticky bits
  localparam int unsigned ALIGN_EQUAL = SIG_W + 3;  // addend with the product's exponent
  localparam int unsigned TOP_OFFSET = WINDOW_W - PRODUCT_W - 1;  // window top above product

  localparam fp_value_t VALUE_ONE = '{
      sign: 1'b0,
      exponent: '0,
      significand: {1'b1, (SIG_W - 1)'(0)},
      default: 1'b0
  };
  localparam fp_value_t VALUE_ZERO = '{
      sign: 1'b0,
      exponent: '0,
      significand: '0,
      is_zero: 1'b1,
      default: 1'b0
  };

  typedef struct packed {
    logic        is_double;
    round_mode_e rm;
    logic        special;         // result fixed in E1
    xlen_t       special_result;
    logic [4:0]  special_fflags;
    logic        mul_only;
    logic        both_zero;       // product and addend are zeros
    logic        sign_product;
    logic        sign_addend;
    logic        subtract;
    fp_exp_t     top_exponent;    // biased exponent of the window's top bit
  } fma_ctrl_t;

  // ==========================================================================
  // E1: UNPACK, SPECIAL CASES, PARTIAL PRODUCTS
  // ==========================================================================
  logic      e1_mul_only;
  logic      e1_add_only;
  logic      e1_negate_product;
  logic      e1_negate_addend;
  fp_value_t e1_a;
  fp_value_t e1_b;
  fp_value_t e1_c;

  always_comb begin
    e1_mul_only       = (e1_op_i == FP_FMUL);
    e1_add_only       = (e1_op_i == FP_FADD) || (e1_op_i == FP_FSUB);
    e1_negate_product = (e1_op_i == FP_FNMSUB) || (e1_op_i == FP_FNMADD);
    e1_negate_addend  = (e1_op_i == FP_FSUB) || (e1_op_i == FP_FMSUB) || (e1_op_i == FP_FNMADD);
  end

  // Addition runs as src1 * 1 + src2
  always_comb begin
    e1_a = unpack(e1_src_a_i, e1_double_i);
    e1_b = e1_add_only ? VALUE_ONE : unpack(e1_src_b_i, e1_double_i);
    if (e1_add_only) begin
      e1_c = unpack(e1_src_b_i, e1_double_i);
    end else if (e1_mul_only) begin
      e1_c = VALUE_ZERO;
    end else begin
      e1_c = unpack(e1_src_c_i, e1_double_i);
    end
  end

  // Subnormal factors enter the multiplier as they are, to keep the
  // normalizing shift off the E1 path. The product takes the shift in E2,
  // beside the addend alignment. The addend needs no normalizing.
  lzc_t       e1_zeros_a;
  lzc_t       e1_zeros_b;
  logic [6:0] e1_product_shift;

  assign e1_zeros_a = leading_zeros({e1_a.significand, 1'b1, (LZC_W - SIG_W - 1)'(0)});
  assign e1_zeros_b = leading_zeros({e1_b.significand, 1'b1, (LZC_W - SIG_W - 1)'(0)});
  assign e1_product_shift = (e1_a.is_zero || e1_b.is_zero) ? '0 : 7'(e1_zeros_a + e1_zeros_b);

  fma_ctrl_t       e1_ctrl;
  logic            e1_product_zero;
  fp_exp_t         e1_product_exponent;
  fp_exp_t         e1_distance;
  logic      [7:0] e1_align;

  assign e1_product_zero = e1_a.is_zero || e1_b.is_zero;
  assign e1_product_exponent = e1_a.exponent + e1_b.exponent
                             - fp_exp_t'(e1_zeros_a) - fp_exp_t'(e1_zeros_b);
  assign e1_distance = e1_product_exponent - e1_c.exponent + fp_exp_t'(ALIGN_EQUAL);

  always_comb begin
    logic    any_nan;
    logic    any_snan;
    logic    product_invalid;
    fp_exp_t top;
    xlen_t   infinity;

    e1_ctrl              = '0;
    e1_ctrl.is_double    = e1_double_i;
    e1_ctrl.rm           = e1_rm_i;
    e1_ctrl.mul_only     = e1_mul_only;
    e1_ctrl.sign_product = e1_a.sign ^ e1_b.sign ^ e1_negate_product;
    e1_ctrl.sign_addend  = e1_c.sign ^ e1_negate_addend;
    e1_ctrl.subtract     = e1_ctrl.sign_product != e1_ctrl.sign_addend;
    e1_ctrl.both_zero    = e1_product_zero && e1_c.is_zero;

    // Alignment of the addend against the product
    top                  = e1_product_exponent + fp_exp_t'(TOP_OFFSET);
    if (e1_c.is_zero) begin
      e1_align = 8'(ALIGN_MAX);
    end else if (e1_product_zero) begin
      e1_align = 8'(ALIGN_EQUAL);
      top      = e1_c.exponent + fp_exp_t'(TOP_OFFSET);
    end else if (e1_distance < 0) begin
      e1_align = '0;
      top      = e1_c.exponent;
    end else if (e1_distance > fp_exp_t'(ALIGN_MAX)) begin
      e1_align = 8'(ALIGN_MAX);
    end else begin
      e1_align = e1_distance[7:0];
    end
    e1_ctrl.top_exponent = top + bias_of(e1_double_i);

    // Special cases
    any_nan              = e1_a.is_nan || e1_b.is_nan || e1_c.is_nan;
    any_snan             = e1_a.is_snan || e1_b.is_snan || e1_c.is_snan;
    product_invalid      = (e1_a.is_inf && e1_b.is_zero) || (e1_a.is_zero && e1_b.is_inf);
    infinity             = e1_double_i ? 64'h7FF0_0000_0000_0000 : 64'hFFFF_FFFF_7F80_0000;
    if (any_nan || product_invalid) begin
      e1_ctrl.special                 = 1'b1;
      e1_ctrl.special_result          = e1_double_i ? CANONICAL_NAN_D : CANONICAL_NAN_S;
      e1_ctrl.special_fflags[FLAG_NV] = any_snan || product_invalid;
    end else if (e1_a.is_inf || e1_b.is_inf) begin
      e1_ctrl.special = 1'b1;
      if (e1_c.is_inf && e1_ctrl.subtract) begin
        e1_ctrl.special_result          = e1_double_i ? CANONICAL_NAN_D : CANONICAL_NAN_S;
        e1_ctrl.special_fflags[FLAG_NV] = 1'b1;
      end else begin
        e1_ctrl.special_result = infinity;
        e1_ctrl.special_result[e1_double_i?63 : 31] = e1_ctrl.sign_product;
      end
    end else if (e1_c.is_inf) begin
      e1_ctrl.special                             = 1'b1;
      e1_ctrl.special_result                      = infinity;
      e1_ctrl.special_result[e1_double_i?63 : 31] = e1_ctrl.sign_addend;
    end
  end

  // The multiplier is cut into two partial products at the E1 register
  logic [ SIG_W+LOW_W-1:0] e1_product_low;
  logic [SIG_W+HIGH_W-1:0] e1_product_high;

  assign e1_product_low  = e1_a.significand * e1_b.significand[LOW_W-1:0];
  assign e1_product_high = e1_a.significand * e1_b.significand[SIG_W-1:LOW_W];

  logic                         e2_valid_q;
  fma_ctrl_t                    e2_ctrl_q;
  logic      [ SIG_W+LOW_W-1:0] e2_product_low_q;
  logic      [SIG_W+HIGH_W-1:0] e2_product_high_q;
  logic      [             6:0] e2_product_shift_q;
  fp_sig_t                      e2_addend_q;
  logic      [             7:0] e2_align_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_valid_q <= 1'b0;
    end else begin
      e2_valid_q <= e1_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e1_valid_i) begin
      e2_ctrl_q          <= e1_ctrl;
      e2_product_low_q   <= e1_product_low;
      e2_product_high_q  <= e1_product_high;
      e2_product_shift_q <= e1_product_shift;
      e2_addend_q        <= e1_c.significand;
      e2_align_q         <= e1_align;
    end
  end

  // ==========================================================================
  // E2: ALIGN AND ADD
  // ==========================================================================
  logic [PRODUCT_W-1:0] e2_product;
  logic [  ALIGN_W-1:0] e2_aligned;
  logic [ WINDOW_W-1:0] e2_addend_window;
  logic                 e2_lost;
  logic [   WINDOW_W:0] e2_sum;

  // Neither shifted partial product passes bit 105, because the shift only
  // removes leading zeros of the factors
  assign e2_product = (PRODUCT_W'(e2_product_low_q) << e2_product_shift_q)
                    + ((PRODUCT_W'(e2_product_high_q) << LOW_W) << e2_product_shift_q);
  assign e2_aligned = {e2_addend_q, WINDOW_W'(0)} >> e2_align_q;
  assign e2_addend_window = e2_aligned[ALIGN_W-1-:WINDOW_W];
  // An addend shifted past the whole window is only sticky
  assign e2_lost = (e2_align_q > 8'(WINDOW_W)) ? (e2_addend_q != '0)
                                               : (e2_aligned[SIG_W-1:0] != '0);

  // Addend bits lost below the window borrow one from the difference, and
  // the remainder shows up as sticky in E3. The reverse difference is formed
  // beside it, so E3 needs no negation. It is only taken without lost bits,
  // because the addend is then far below the product.
  logic [WINDOW_W-1:0] e2_magnitude;
  logic                e2_negative;

  always_comb begin
    logic [  WINDOW_W:0] product_window;
    logic [  WINDOW_W:0] addend_window;
    logic [WINDOW_W-1:0] reverse;
    product_window = (WINDOW_W + 1)'({e2_product, 2'b00});
    addend_window = e2_ctrl_q.subtract ? {1'b1, ~e2_addend_window} : {1'b0, e2_addend_window};
    e2_sum = product_window + addend_window + (WINDOW_W + 1)'(e2_ctrl_q.subtract && !e2_lost);
    reverse = e2_addend_window + ~product_window[WINDOW_W-1:0] + 1'b1;
    e2_negative = e2_ctrl_q.subtract && e2_sum[WINDOW_W];
    e2_magnitude = e2_negative ? reverse : e2_sum[WINDOW_W-1:0];
  end

  logic                     e3_valid_q;
  fma_ctrl_t                e3_ctrl_q;
  logic      [WINDOW_W-1:0] e3_magnitude_q;
  logic                     e3_negative_q;
  logic                     e3_lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e3_valid_q <= 1'b0;
    end else begin
      e3_valid_q <= e2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e2_valid_q) begin
      e3_ctrl_q <= e2_ctrl_q;
      e3_magnitude_q <= e2_magnitude;
      e3_negative_q <= e2_negative;
      e3_lost_q <= e2_lost;
    end
  end

  // ==========================================================================
  // E3: NORMALIZE AND ROUND
  // ==========================================================================
  logic                 e3_exact_zero;
  lzc_t                 e3_shift;
  logic  [WINDOW_W-1:0] e3_normalized;
  logic                 e3_sign;
  xlen_t                e3_rounded;
  logic  [         4:0] e3_rounded_fflags;

  assign e3_exact_zero = (e3_magnitude_q == '0) && !e3_lost_q;
  assign e3_shift = leading_zeros({e3_magnitude_q, 1'b1, (LZC_W - WINDOW_W - 1)'(0)});
  assign e3_normalized = e3_magnitude_q << e3_shift;
  assign e3_sign = e3_negative_q ? e3_ctrl_q.sign_addend : e3_ctrl_q.sign_product;

  enc_fpu_round u_round (
      .double_i     (e3_ctrl_q.is_double),
      .rm_i         (e3_ctrl_q.rm),
      .sign_i       (e3_sign),
      .exponent_i   (e3_ctrl_q.top_exponent - fp_exp_t'(e3_shift)),
      .significand_i(e3_normalized[WINDOW_W-1-:ROUND_W]),
      .sticky_i     ((e3_normalized[WINDOW_W-ROUND_W-1:0] != '0) || e3_lost_q),
      .result_o     (e3_rounded),
      .fflags_o     (e3_rounded_fflags)
  );

  // An exact zero takes the sign of like-signed zero terms, or else depends
  // on the rounding mode. A plain multiply keeps the sign of its product.
  always_comb begin
    logic zero_sign;
    if (e3_ctrl_q.mul_only) begin
      zero_sign = e3_ctrl_q.sign_product;
    end else if (e3_ctrl_q.both_zero && !e3_ctrl_q.subtract) begin
      zero_sign = e3_ctrl_q.sign_product;
    end else begin
      zero_sign = (e3_ctrl_q.rm == RM_RDN);
    end

    e3_result_o = e3_rounded;
    e3_fflags_o = e3_rounded_fflags;
    if (e3_ctrl_q.special) begin
      e3_result_o = e3_ctrl_q.special_result;
      e3_fflags_o = e3_ctrl_q.special_fflags;
    end else if (e3_exact_zero) begin
      e3_result_o = e3_ctrl_q.is_double ? {zero_sign, 63'd0} : {32'hFFFF_FFFF, zero_sign, 31'd0};
      e3_fflags_o = '0;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // Only the flop enables read the last valid
  logic unused_valid;
  assign unused_valid = e3_valid_q;
  // verilator lint_on UNUSEDSIGNAL

endmodule

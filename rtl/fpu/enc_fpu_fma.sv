// Fused multiply-add datapath in three execute stages, one op a cycle.
module enc_fpu_fma
  import enc_pkg::*;
  import enc_fpu_pkg::*;
(
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              e1_valid_i,
  input  fma_op_t           e1_op_i,
  input  logic              e1_double_i,
  input  logic        [8:0] e1_sig_double_i,    // copies of the format, see SIG_*
  input  logic        [4:0] e1_sig_add_only_i,  // copies of add_only, see ADD_*
  input  round_mode_e       e1_rm_i,
  input  xlen_t             e1_src_a_i,
  input  xlen_t             e1_src_b_i,
  input  xlen_t             e1_src_c_i,
  output xlen_t             e3_result_o,        // final value, or the significand to round
  output logic        [4:0] e3_fflags_o,
  output fp_round_t         e3_round_o
);

  localparam int unsigned PRODUCT_W = 2 * SIG_W;
  localparam int unsigned SIG_A_LOW = 0;  // two copies each, for the halves of the significand
  localparam int unsigned SIG_A_HIGH = 2;
  localparam int unsigned SIG_B_LOW = 4;  // two copies, for the halves of the low part
  localparam int unsigned SIG_B_HIGH = 6;
  localparam int unsigned SIG_C = 7;
  localparam int unsigned SIG_ZEROS = 8;
  localparam int unsigned ADD_B_LOW = 0;  // two copies, as for the format
  localparam int unsigned ADD_B_HIGH = 2;
  localparam int unsigned ADD_C = 3;
  localparam int unsigned ADD_ZEROS = 4;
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
  // verilator lint_off UNUSEDSIGNAL
  // The exponents are taken from the fields directly
  fp_value_t e1_a;
  fp_value_t e1_b;
  fp_value_t e1_c;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    e1_mul_only       = e1_op_i.mul_only;
    e1_add_only       = e1_op_i.add_only;
    e1_negate_product = e1_op_i.negate_product;
    e1_negate_addend  = e1_op_i.negate_addend;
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

  // The datapath takes the significands without the NaN-box check, because
  // an unboxed single operand only leads to the canonical NaN
  fp_sig_t e1_sig_a_low;  // one copy for each partial product
  fp_sig_t e1_sig_a_high;
  fp_sig_t e1_sig_b;
  fp_sig_t e1_sig_c;

  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    // Each supplies its own half of the significand
    fp_sig_t sig_a_low_0;
    fp_sig_t sig_a_low_1;
    fp_sig_t sig_a_high_0;
    fp_sig_t sig_a_high_1;
    fp_sig_t sig_b_low_0;
    fp_sig_t sig_b_low_1;
    fp_sig_t sig_b_high;
    // verilator lint_on UNUSEDSIGNAL
    sig_a_low_0 = raw_significand(e1_src_a_i, e1_sig_double_i[SIG_A_LOW]);
    sig_a_low_1 = raw_significand(e1_src_a_i, e1_sig_double_i[SIG_A_LOW+1]);
    sig_a_high_0 = raw_significand(e1_src_a_i, e1_sig_double_i[SIG_A_HIGH]);
    sig_a_high_1 = raw_significand(e1_src_a_i, e1_sig_double_i[SIG_A_HIGH+1]);
    e1_sig_a_low = {sig_a_low_1[SIG_W-1:LOW_W], sig_a_low_0[LOW_W-1:0]};
    e1_sig_a_high = {sig_a_high_1[SIG_W-1:LOW_W], sig_a_high_0[LOW_W-1:0]};
    sig_b_low_0 = e1_sig_add_only_i[ADD_B_LOW] ? VALUE_ONE.significand :
        raw_significand(e1_src_b_i, e1_sig_double_i[SIG_B_LOW]);
    sig_b_low_1 = e1_sig_add_only_i[ADD_B_LOW+1] ? VALUE_ONE.significand :
        raw_significand(e1_src_b_i, e1_sig_double_i[SIG_B_LOW+1]);
    sig_b_high = e1_sig_add_only_i[ADD_B_HIGH] ? VALUE_ONE.significand :
        raw_significand(e1_src_b_i, e1_sig_double_i[SIG_B_HIGH]);
    e1_sig_b = {sig_b_high[SIG_W-1:LOW_W], sig_b_low_1[LOW_W-1:LOW_W/2], sig_b_low_0[LOW_W/2-1:0]};
    e1_sig_c =
        raw_significand(e1_sig_add_only_i[ADD_C] ? e1_src_b_i : e1_src_c_i, e1_sig_double_i[SIG_C]);
  end

  // Subnormal factors enter the multiplier as they are, to keep the
  // normalizing shift off the E1 path. The product takes the shift in E2,
  // beside the addend alignment. The addend needs no normalizing.
  lzc_t       e1_zeros_a;
  lzc_t       e1_zeros_b;
  logic [6:0] e1_product_shift;

  // Both formats are counted and the format selects, off the significand mux
  function automatic lzc_t significand_zeros(xlen_t value, logic double);
    lzc_t zeros_d;
    lzc_t zeros_s;
    zeros_d = leading_zeros({raw_significand(value, 1'b1), 1'b1, (LZC_W - SIG_W - 1)'(0)});
    zeros_s = leading_zeros({raw_significand(value, 1'b0), 1'b1, (LZC_W - SIG_W - 1)'(0)});
    return double ? zeros_d : zeros_s;
  endfunction

  assign e1_zeros_a = significand_zeros(e1_src_a_i, e1_sig_double_i[SIG_ZEROS]);
  assign e1_zeros_b = e1_sig_add_only_i[ADD_ZEROS] ? '0 : significand_zeros(
      e1_src_b_i, e1_sig_double_i[SIG_ZEROS]
  );
  assign e1_product_shift = (e1_a.is_zero || e1_b.is_zero) ? '0 : 7'(e1_zeros_a + e1_zeros_b);

  fma_ctrl_t       e1_ctrl;
  logic            e1_product_zero;
  fp_exp_t         e1_distance;
  logic      [7:0] e1_align;

  // Exponent sums on the biased fields, each as one multi-operand add
  fp_exp_t         e1_field_a;
  fp_exp_t         e1_field_b;
  fp_exp_t         e1_field_c;
  fp_exp_t         e1_top_product;

  always_comb begin
    e1_field_a = biased_exponent(e1_src_a_i, e1_double_i);
    e1_field_b = e1_add_only ? bias_of(e1_double_i) : biased_exponent(e1_src_b_i, e1_double_i);
    e1_field_c = biased_exponent(e1_add_only ? e1_src_b_i : e1_src_c_i, e1_double_i);
  end

  assign e1_product_zero = e1_a.is_zero || e1_b.is_zero;
  assign e1_distance = e1_field_a + e1_field_b - e1_field_c - fp_exp_t'(e1_zeros_a)
                     - fp_exp_t'(e1_zeros_b) + fp_exp_t'(ALIGN_EQUAL) - bias_of(
      e1_double_i
  );
  assign e1_top_product = e1_field_a + e1_field_b - fp_exp_t'(e1_zeros_a) - fp_exp_t'(e1_zeros_b)
                        + fp_exp_t'(TOP_OFFSET) - bias_of(
      e1_double_i
  );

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
    top                  = e1_top_product;
    if (e1_c.is_zero) begin
      e1_align = 8'(ALIGN_MAX);
    end else if (e1_product_zero) begin
      e1_align = 8'(ALIGN_EQUAL);
      top      = e1_field_c + fp_exp_t'(TOP_OFFSET);
    end else if (e1_distance < 0) begin
      e1_align = '0;
      top      = e1_field_c;
    end else if (e1_distance > fp_exp_t'(ALIGN_MAX)) begin
      e1_align = 8'(ALIGN_MAX);
    end else begin
      e1_align = e1_distance[7:0];
    end
    e1_ctrl.top_exponent = top;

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

  enc_fpu_multiplier #(
    .A_W(SIG_W),
    .B_W(LOW_W)
  ) u_multiply_low (
    .a_i      (e1_sig_a_low),
    .b_i      (e1_sig_b[LOW_W-1:0]),
    .product_o(e1_product_low)
  );

  enc_fpu_multiplier #(
    .A_W(SIG_W),
    .B_W(HIGH_W)
  ) u_multiply_high (
    .a_i      (e1_sig_a_high),
    .b_i      (e1_sig_b[SIG_W-1:LOW_W]),
    .product_o(e1_product_high)
  );

  // Addend bit i lands below the window when the alignment passes i plus
  // LOST_BASE, so bits are lost exactly when it passes LOST_BASE plus the
  // trailing zeros of the addend. This compare replaces an OR of the
  // shifted-out bits in E2, which fed the carry-in of the adder.
  localparam int unsigned LOST_BASE = WINDOW_W - SIG_W;
  localparam logic [7:0] LOST_NEVER = 8'hFF;

  logic    [7:0] e1_lost_limit;
  fp_sig_t       e1_addend;

  always_comb begin
    fp_sig_t       reversed;
    logic    [5:0] trailing;
    e1_addend = e1_mul_only ? '0 : e1_sig_c;
    for (int i = 0; i < SIG_W; i++) begin
      reversed[i] = e1_addend[SIG_W-1-i];
    end
    trailing      = 6'(leading_zeros({reversed, 1'b1, (LZC_W - SIG_W - 1)'(0)}));
    e1_lost_limit = (e1_addend == '0) ? LOST_NEVER : 8'(trailing) + 8'(LOST_BASE);
  end

  logic                         e2_valid_q;
  fma_ctrl_t                    e2_ctrl_q;
  logic      [ SIG_W+LOW_W-1:0] e2_product_low_q;
  logic      [SIG_W+HIGH_W-1:0] e2_product_high_q;
  fp_sig_t                      e2_addend_q;  // inverted for a subtraction
  logic      [             7:0] e2_lost_limit_q;

  // The shift amounts drive every mux of their shifters, so each is held in
  // several copies that split the shifter's bits between them. The copies are
  // kept, because synthesis joins equal registers.
  localparam int unsigned PRODUCT_COPIES = 8;  // for each partial product
  localparam int unsigned ALIGN_COPIES = 16;

  (* keep *) logic [2*PRODUCT_COPIES-1:0][6:0] e2_product_shift_q;
  (* keep *) logic [ALIGN_COPIES-1:0][7:0] e2_align_q;
  (* keep *) logic [ALIGN_COPIES-1:0] e2_fill_q;  // copies of subtract, which fills the window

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
      e2_product_shift_q <= {(2 * PRODUCT_COPIES) {e1_product_shift}};
      e2_addend_q        <= e1_addend ^ {SIG_W{e1_ctrl.subtract}};
      e2_align_q         <= {ALIGN_COPIES{e1_align}};
      e2_fill_q          <= {ALIGN_COPIES{e1_ctrl.subtract}};
      e2_lost_limit_q    <= e1_lost_limit;
    end
  end

  // ==========================================================================
  // E2: ALIGN AND ADD
  // ==========================================================================
  // verilator lint_off UNUSEDSIGNAL
  // The bits below the window are found lost from the trailing zeros in E1
  logic [ ALIGN_W-1:0] e2_aligned;
  // verilator lint_on UNUSEDSIGNAL
  logic [WINDOW_W-1:0] e2_addend_window;
  logic                e2_lost;
  logic [  WINDOW_W:0] e2_sum;

  // Neither shifted partial product passes bit 105, because the shift only
  // removes leading zeros of the factors
  logic [  WINDOW_W:0] e2_low_window;
  logic [  WINDOW_W:0] e2_high_window;

  // Shifters written by levels, each copy of a shift amount serving a run of
  // adjacent bits. Alignment bits below the window are never used.
  function automatic int unsigned align_copy(int unsigned position);
    return (position < SIG_W) ? 0 : (ALIGN_COPIES * (position - SIG_W)) / WINDOW_W;
  endfunction

  always_comb begin
    logic [PRODUCT_W-1:0] low;
    logic [PRODUCT_W-1:0] high;
    low  = PRODUCT_W'(e2_product_low_q);
    high = PRODUCT_W'(e2_product_high_q) << LOW_W;
    for (int level = 0; level < 7; level++) begin
      for (int i = PRODUCT_W - 1; i >= 0; i--) begin
        if (e2_product_shift_q[(PRODUCT_COPIES*i)/PRODUCT_W][level]) begin
          low[i] = (i >= (1 << level)) ? low[i-(1<<level)] : 1'b0;
        end
        if (e2_product_shift_q[PRODUCT_COPIES+(PRODUCT_COPIES*i)/PRODUCT_W][level]) begin
          high[i] = (i >= (1 << level)) ? high[i-(1<<level)] : 1'b0;
        end
      end
    end
    e2_low_window  = (WINDOW_W + 1)'({low, 2'b00});
    e2_high_window = (WINDOW_W + 1)'({high, 2'b00});
  end

  // The addend of a subtraction arrives inverted, and ones fill the window
  // around it, so the window needs no inversion after the shift
  always_comb begin
    for (int i = 0; i < ALIGN_W; i++) begin
      e2_aligned[i] = (i >= WINDOW_W) ? e2_addend_q[i-WINDOW_W] : e2_fill_q[align_copy(i)];
    end
    for (int level = 0; level < 8; level++) begin
      for (int i = 0; i < ALIGN_W; i++) begin
        if (e2_align_q[align_copy(i)][level]) begin
          e2_aligned[i] = (i + (1 << level) < ALIGN_W) ? e2_aligned[i+(1<<level)]
                                                        : e2_fill_q[align_copy(i)];
        end
      end
    end
  end

  assign e2_addend_window = e2_aligned[ALIGN_W-1-:WINDOW_W];
  assign e2_lost = (e2_align_q[0] > e2_lost_limit_q);

  // Addend bits lost below the window borrow one from the difference, and
  // the remainder shows up as sticky in E3. The reverse difference is formed
  // beside it, so E3 needs no negation. It is only taken without lost bits,
  // because the addend is then far below the product. Both sums reduce their
  // three terms with a carry-save row first.
  logic [WINDOW_W-1:0] e2_magnitude;
  logic                e2_negative;

  always_comb begin
    logic [  WINDOW_W:0] addend_window;
    logic [  WINDOW_W:0] forward_sum;
    logic [WINDOW_W-1:0] forward_carry;
    logic [WINDOW_W-1:0] reverse_sum;
    logic [WINDOW_W-2:0] reverse_carry;
    logic [WINDOW_W-1:0] low_inverted;
    logic [WINDOW_W-1:0] high_inverted;
    logic [WINDOW_W-1:0] reverse;

    addend_window = {e2_fill_q[ALIGN_COPIES-1], e2_addend_window};
    forward_sum = e2_low_window ^ e2_high_window ^ addend_window;
    forward_carry = (e2_low_window[WINDOW_W-1:0] & e2_high_window[WINDOW_W-1:0])
                  | (e2_low_window[WINDOW_W-1:0] & addend_window[WINDOW_W-1:0])
                  | (e2_high_window[WINDOW_W-1:0] & addend_window[WINDOW_W-1:0]);
    e2_sum = (WINDOW_W + 1)'(prefix_add(
      add_t'(forward_sum),
      add_t'({
        forward_carry[WINDOW_W-1:0], 1'b0
      }),
      e2_ctrl_q.subtract && !e2_lost
    ));

    low_inverted = ~e2_low_window[WINDOW_W-1:0];
    high_inverted = ~e2_high_window[WINDOW_W-1:0];
    reverse_sum = ~e2_addend_window ^ low_inverted ^ high_inverted;
    reverse_carry = (~e2_addend_window[WINDOW_W-2:0] & low_inverted[WINDOW_W-2:0])
                  | (~e2_addend_window[WINDOW_W-2:0] & high_inverted[WINDOW_W-2:0])
                  | (low_inverted[WINDOW_W-2:0] & high_inverted[WINDOW_W-2:0]);
    reverse = WINDOW_W'(prefix_add(add_t'(reverse_sum), add_t'({reverse_carry, 1'b1}), 1'b1));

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
  // E3: NORMALIZE
  // ==========================================================================
  // The normalized sum is rounded in WB, where the register file write and
  // the bypass registers leave most of the cycle free
  logic                e3_exact_zero;
  lzc_t                e3_shift;
  logic [WINDOW_W-1:0] e3_normalized;
  logic                e3_sign;

  assign e3_exact_zero = (e3_magnitude_q == '0) && !e3_lost_q;
  assign e3_shift = leading_zeros({e3_magnitude_q, 1'b1, (LZC_W - WINDOW_W - 1)'(0)});
  assign e3_normalized = e3_magnitude_q << e3_shift;
  assign e3_sign = e3_negative_q ? e3_ctrl_q.sign_addend : e3_ctrl_q.sign_product;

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

    e3_result_o          = e3_normalized[WINDOW_W-1-:ROUND_W];
    e3_fflags_o          = '0;
    e3_round_o           = '0;
    e3_round_o.valid     = 1'b1;
    e3_round_o.is_double = e3_ctrl_q.is_double;
    e3_round_o.rm        = e3_ctrl_q.rm;
    e3_round_o.sign      = e3_sign;
    e3_round_o.exponent  = e3_ctrl_q.top_exponent - fp_exp_t'(e3_shift);
    e3_round_o.shift     = {ROUND_SHIFT_COPIES{denormal_shift(e3_round_o.exponent)}};
    e3_round_o.sticky    = (e3_normalized[WINDOW_W-ROUND_W-1:0] != '0) || e3_lost_q;
    if (e3_ctrl_q.special) begin
      e3_result_o      = e3_ctrl_q.special_result;
      e3_fflags_o      = e3_ctrl_q.special_fflags;
      e3_round_o.valid = 1'b0;
    end else if (e3_exact_zero) begin
      e3_result_o = e3_ctrl_q.is_double ? {zero_sign, 63'd0} : {32'hFFFF_FFFF, zero_sign, 31'd0};
      e3_round_o.valid = 1'b0;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // Only the flop enables read the last valid
  logic unused_valid;
  assign unused_valid = e3_valid_q;
  // verilator lint_on UNUSEDSIGNAL

endmodule

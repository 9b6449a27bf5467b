// Divide and square root by restoring digit recurrence, two bits a cycle.
module enc_fpu_divsqrt
  import enc_pkg::*;
  import enc_fpu_pkg::*;
(
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              start_i,
  input  fp_op_e            op_i,
  input  logic              double_i,
  input  round_mode_e       rm_i,
  input  xlen_t             src_a_i,
  input  xlen_t             src_b_i,
  input  fpu_tag_t          tag_i,
  input  logic              flush_i,
  input  redirect_t         redirect_i,
  input  logic              slot_free_i,  // FP write port free two cycles from now
  output logic              busy_o,
  output wakeup_t           wakeup_o,
  output logic              done_o,       // result in the WB register at the next edge
  output fpu_tag_t          tag_o,
  output xlen_t             result_o,     // special value, or the significand to round
  output logic        [4:0] fflags_o,
  output fp_round_t         round_o       // rounding in WB
);

  localparam int unsigned REM_W = SIG_W + 5;
  localparam int unsigned ROOT_W = SIG_W + 1;  // result bits plus a guard bit
  localparam int unsigned RADICAND_W = 2 * ROOT_W;
  localparam int unsigned STEPS = 2;  // digits a cycle
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned CYCLES_D = ROOT_W / STEPS;
  localparam int unsigned CYCLES_S = 13;

  typedef enum logic [2:0] {
    DS_IDLE,
    DS_NORM,
    DS_ITER,
    DS_ROUND,
    DS_WAIT,
    DS_WRITE
  } ds_state_e;

  // ==========================================================================
  // CONTROL
  // ==========================================================================
  ds_state_e                 state_q;
  ds_state_e                 state_d;
  logic        [COUNT_W-1:0] count_q;
  fpu_tag_t                  tag_q;
  logic                      sqrt_q;
  logic                      double_q;
  round_mode_e               rm_q;
  logic                      abort;
  logic                      start;
  logic                      start_special;

  assign start = start_i && (state_q == DS_IDLE);
  assign abort = (state_q != DS_IDLE) && (flush_i || op_younger(tag_q.gct, tag_q.slot, redirect_i));

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      DS_IDLE:  if (start) state_d = start_special ? DS_WAIT : DS_NORM;
      DS_NORM:  state_d = DS_ITER;
      DS_ITER:  if (count_q == COUNT_W'(1)) state_d = DS_ROUND;
      DS_ROUND: state_d = DS_WAIT;
      DS_WAIT:  if (slot_free_i) state_d = DS_WRITE;
      DS_WRITE: state_d = DS_IDLE;
      default:  state_d = DS_IDLE;
    endcase
    if (abort) begin
      state_d = DS_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DS_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      tag_q     <= tag_i;
      sqrt_q    <= (op_i == FP_FSQRT);
      double_q  <= double_i;
      rm_q      <= rm_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == DS_NORM) begin
      count_q <= double_q ? COUNT_W'(CYCLES_D) : COUNT_W'(CYCLES_S);
    end else if (state_q == DS_ITER) begin
      count_q <= count_q - 1'b1;
    end
  end

  // ==========================================================================
  // OPERANDS AND SPECIAL CASES
  // ==========================================================================
  // The operands are normalized in the cycle after E1, off the E1 path
  fp_value_t       start_a;
  fp_value_t       start_b;
  xlen_t           special_result;
  logic      [4:0] special_fflags;
  fp_value_t       a_q;
  fp_value_t       b_q;

  assign start_a = unpack(src_a_i, double_i);
  assign start_b = unpack(src_b_i, double_i);

  always_comb begin
    xlen_t nan;
    xlen_t infinity;
    xlen_t zero;
    logic  sign;
    nan            = double_i ? CANONICAL_NAN_D : CANONICAL_NAN_S;
    infinity       = double_i ? 64'h7FF0_0000_0000_0000 : 64'hFFFF_FFFF_7F80_0000;
    zero           = double_i ? 64'h0 : 64'hFFFF_FFFF_0000_0000;
    start_special  = 1'b1;
    special_result = nan;
    special_fflags = '0;
    sign           = start_a.sign ^ start_b.sign;

    if (op_i == FP_FSQRT) begin
      if (start_a.is_nan) begin
        special_fflags[FLAG_NV] = start_a.is_snan;
      end else if (start_a.is_zero) begin
        special_result = zero;
        special_result[double_i?63 : 31] = start_a.sign;
      end else if (start_a.sign) begin
        special_fflags[FLAG_NV] = 1'b1;
      end else if (start_a.is_inf) begin
        special_result = infinity;
      end else begin
        start_special = 1'b0;
      end
    end else begin
      if (start_a.is_nan || start_b.is_nan) begin
        special_fflags[FLAG_NV] = start_a.is_snan || start_b.is_snan;
      end else if ((start_a.is_inf && start_b.is_inf) || (start_a.is_zero && start_b.is_zero)) begin
        special_fflags[FLAG_NV] = 1'b1;
      end else if (start_a.is_inf || start_b.is_zero) begin
        special_result = infinity;
        special_result[double_i?63 : 31] = sign;
        special_fflags[FLAG_DZ] = start_b.is_zero && !start_a.is_inf;
      end else if (start_a.is_zero || start_b.is_inf) begin
        special_result = zero;
        special_result[double_i?63 : 31] = sign;
      end else begin
        start_special = 1'b0;
      end
    end
  end

  // The leading zeros of a subnormal significand are counted at the start,
  // so NORM only shifts. Each count drives every mux of its shifter and is
  // held in copies, each serving a run of adjacent bits. The copies are kept,
  // because synthesis joins equal registers.
  localparam int unsigned ZEROS_W = $clog2(SIG_W + 1);
  localparam int unsigned ZEROS_COPIES = 4;

  logic [ZEROS_W-1:0] start_zeros_a;
  logic [ZEROS_W-1:0] start_zeros_b;
  (* keep *) logic [ZEROS_COPIES-1:0][ZEROS_W-1:0] zeros_a_q;
  (* keep *) logic [ZEROS_COPIES-1:0][ZEROS_W-1:0] zeros_b_q;

  assign start_zeros_a = start_a.is_zero ? '0 : ZEROS_W'(leading_zeros(
      {start_a.significand, 1'b1, (LZC_W - SIG_W - 1)'(0)}
  ));
  assign start_zeros_b = start_b.is_zero ? '0 : ZEROS_W'(leading_zeros(
      {start_b.significand, 1'b1, (LZC_W - SIG_W - 1)'(0)}
  ));

  always_ff @(posedge clk_i) begin
    if (start) begin
      a_q       <= start_a;
      b_q       <= start_b;
      zeros_a_q <= {ZEROS_COPIES{start_zeros_a}};
      zeros_b_q <= {ZEROS_COPIES{start_zeros_b}};
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // The classes were used at the start
  fp_value_t                  a;
  fp_value_t                  b;
  // verilator lint_on UNUSEDSIGNAL
  logic                       norm_sign;
  fp_exp_t                    norm_exponent;
  logic      [     REM_W-1:0] norm_remainder;
  logic      [RADICAND_W-1:0] norm_radicand;
  logic                       norm_adjust;

  always_comb begin
    a          = a_q;
    b          = b_q;
    a.exponent = a_q.exponent - fp_exp_t'(zeros_a_q[0]);
    b.exponent = b_q.exponent - fp_exp_t'(zeros_b_q[0]);
    for (int level = 0; level < ZEROS_W; level++) begin
      for (int i = SIG_W - 1; i >= 0; i--) begin
        if (zeros_a_q[(ZEROS_COPIES*i)/SIG_W][level]) begin
          a.significand[i] = (i >= (1 << level)) ? a.significand[i-(1<<level)] : 1'b0;
        end
        if (zeros_b_q[(ZEROS_COPIES*i)/SIG_W][level]) begin
          b.significand[i] = (i >= (1 << level)) ? b.significand[i-(1<<level)] : 1'b0;
        end
      end
    end
  end

  always_comb begin
    logic a_less;
    logic odd;
    a_less        = (a.significand < b.significand);
    odd           = a.exponent[0];
    norm_radicand = '0;
    norm_adjust   = 1'b0;
    if (sqrt_q) begin
      norm_sign      = a.sign;
      norm_exponent  = ((a.exponent - fp_exp_t'(odd)) >>> 1) + bias_of(double_q);
      norm_remainder = '0;
      norm_radicand  = {odd ? {a.significand, 1'b0} : {1'b0, a.significand}, ROOT_W'(0)};
    end else begin
      norm_sign      = a.sign ^ b.sign;
      norm_exponent  = a.exponent - b.exponent + bias_of(double_q);
      norm_adjust    = a_less;
      norm_remainder = a_less ? REM_W'({a.significand, 1'b0}) : REM_W'(a.significand);
    end
  end

  // ==========================================================================
  // RECURRENCE
  // ==========================================================================
  logic                     sign_q;
  fp_exp_t                  exponent_q;
  logic                     adjust_q;  // quotient below one, taken off the exponent in ITER
  fp_sig_t                  divisor_q;
  logic    [     REM_W-1:0] remainder_q;
  logic    [    ROOT_W-1:0] root_q;
  logic    [RADICAND_W-1:0] radicand_q;
  logic    [     REM_W-1:0] remainder_d;
  logic    [    ROOT_W-1:0] root_d;
  logic    [RADICAND_W-1:0] radicand_d;

  // Two digits a cycle. The second digit is formed for both values of the
  // first at once, so a single carry-propagate add sits in the loop.
  // Divide: with R the remainder and d the divisor, the first digit tests
  // R - d, the second 2R - d or 2R - 3d. Root: with Q the root, the first
  // digit tests P1 - (4Q + 1), the second P2 - (8Q + 1) or
  // P2 - 16Q - 8Q - 9, where P1 and P2 bring down two and four radicand bits.
  localparam int unsigned SPEC_W = REM_W + 4;
  typedef logic signed [SPEC_W-1:0] spec_t;

  always_comb begin
    spec_t              remainder;
    spec_t              divisor;
    spec_t              root;
    spec_t              first;
    spec_t              second_low;
    spec_t              second_high;
    spec_t              keep_low;
    spec_t              keep_high;
    logic  [       1:0] upper_bits;
    logic  [       1:0] lower_bits;
    logic               digit_high;
    logic               digit_low;
    spec_t              next;
    spec_t              minuend;
    spec_t              subtrahend;
    spec_t              low_term;
    spec_t              high_term;
    spec_t              high_extra;
    spec_t              high_sum;
    logic  [SPEC_W-2:0] high_carry;

    remainder  = spec_t'(remainder_q);
    divisor    = spec_t'(divisor_q);
    root       = spec_t'(root_q);
    upper_bits = radicand_q[RADICAND_W-1-:2];
    lower_bits = radicand_q[RADICAND_W-3-:2];
    if (sqrt_q) begin
      minuend    = (remainder <<< 2) | spec_t'(upper_bits);
      subtrahend = (root <<< 2) | spec_t'(1);
      keep_low   = (remainder <<< 4) | (spec_t'(upper_bits) <<< 2) | spec_t'(lower_bits);
      low_term   = (root <<< 3) | spec_t'(1);
      high_term    = (root <<< 4) | spec_t'(9);
      high_extra   = root <<< 3;
    end else begin
      minuend    = remainder;
      subtrahend = divisor;
      keep_low   = remainder <<< 1;
      low_term   = divisor;
      high_term  = divisor;
      high_extra = divisor <<< 1;
    end

    // Each difference is a + ~b + 1, the three-term one after a carry-save row
    first = spec_t'(prefix_add(add_t'(minuend), add_t'(spec_t'(~subtrahend)), 1'b1));
    second_low = spec_t'(prefix_add(add_t'(keep_low), add_t'(spec_t'(~low_term)), 1'b1));
    high_sum = keep_low ^ ~high_term ^ ~high_extra;
    high_carry = (SPEC_W - 1)'((keep_low & ~high_term) | (keep_low & ~high_extra)
                             | (~high_term & ~high_extra));
    second_high = spec_t'(prefix_add(add_t'(high_sum), add_t'({high_carry, 1'b1}), 1'b1));
    keep_high = sqrt_q ? ((first <<< 2) | spec_t'(lower_bits)) : (first <<< 1);

    digit_high = !first[SPEC_W-1];
    if (digit_high) begin
      digit_low = !second_high[SPEC_W-1];
      next      = digit_low ? second_high : keep_high;
    end else begin
      digit_low = !second_low[SPEC_W-1];
      next      = digit_low ? second_low : keep_low;
    end

    remainder_d = sqrt_q ? REM_W'(next) : REM_W'(next <<< 1);
    root_d      = {root_q[ROOT_W-3:0], digit_high, digit_low};
    radicand_d  = radicand_q << 4;
  end

  always_ff @(posedge clk_i) begin
    if (state_q == DS_NORM) begin
      sign_q      <= norm_sign;
      exponent_q  <= norm_exponent;
      adjust_q    <= norm_adjust;
      divisor_q   <= b.significand;
      remainder_q <= norm_remainder;
      root_q      <= '0;
      radicand_q  <= norm_radicand;
    end else if (state_q == DS_ITER) begin
      exponent_q  <= exponent_q - fp_exp_t'(adjust_q);
      adjust_q    <= 1'b0;
      remainder_q <= remainder_d;
      root_q      <= root_d;
      radicand_q  <= radicand_d;
    end
  end

  // ==========================================================================
  // ROUND
  // ==========================================================================
  // The result is rounded in WB, by the rounding of the FMA results. ROUND
  // only captures the significand and the sticky bit.
  logic  [ROUND_W-1:0] round_significand;
  xlen_t               result_q;
  logic  [        4:0] fflags_q;
  logic                round_q;
  logic                sticky_q;

  assign round_significand = double_q ? {root_q, (ROUND_W - ROOT_W)'(0)}
                                      : {root_q[2*CYCLES_S-1:0], (ROUND_W - 2 * CYCLES_S)'(0)};

  always_ff @(posedge clk_i) begin
    if (start) begin
      result_q <= special_result;
      fflags_q <= special_fflags;
      round_q  <= 1'b0;
    end else if (state_q == DS_ROUND) begin
      result_q <= round_significand;
      fflags_q <= '0;
      round_q  <= 1'b1;
      sticky_q <= (remainder_q != '0);
    end
  end

  always_comb begin
    round_o           = '0;
    round_o.valid     = round_q;
    round_o.is_double = double_q;
    round_o.rm        = rm_q;
    round_o.sign      = sign_q;
    round_o.exponent  = exponent_q;
    round_o.shift     = {ROUND_SHIFT_COPIES{denormal_shift(exponent_q)}};
    round_o.sticky    = sticky_q;
  end

  // ==========================================================================
  // WAKEUP AND WRITE
  // ==========================================================================
  // The wakeup goes out when the write slot is claimed, WAKE_AHEAD cycles
  // before the result is in the WB register. A trapping op announces too,
  // because the announcement is what frees the divider in the ISU.
  always_comb begin
    wakeup_o       = '0;
    wakeup_o.valid = (state_q == DS_WAIT) && slot_free_i && !abort;
    wakeup_o.is_fp = 1'b1;
    wakeup_o.preg  = tag_q.pdst;
  end

  assign busy_o    = (state_q != DS_IDLE);
  assign done_o    = (state_q == DS_WRITE) && !abort;
  assign tag_o     = tag_q;
  assign result_o  = result_q;
  assign fflags_o  = fflags_q;

endmodule

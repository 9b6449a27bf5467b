// Radix-4 divider of FX0 that starts at the dividend's highest significant digit.
module enc_fxu_div
  import enc_pkg::*;
  import enc_fxu_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        start_i,
  input  op_t         op_i,
  input  xlen_t       src_a_i,
  input  xlen_t       src_b_i,
  input  fxu_tag_t    tag_i,
  input  logic        flush_i,
  input  redirect_t   redirect_i,
  input  logic        slot_free_i,  // FX0 write port free two cycles from now
  output logic        busy_o,
  output logic        ready_o,      // may claim the write slot
  output logic        writing_o,    // result enters WB at the next edge
  output fxu_tag_t    tag_o,
  output wakeup_t     wakeup_o,
  output fxu_result_t result_o
);

  localparam int unsigned COUNT_W = 6;
  localparam int unsigned PARTIAL_W = XLEN + 3;
  localparam int unsigned DIGITS = XLEN / 2;
  localparam int unsigned DIGIT_LEVELS = $clog2(DIGITS);

  typedef logic [PARTIAL_W-1:0] partial_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef enum logic [2:0] {
    DIV_IDLE,
    DIV_ABS,
    DIV_NORM,
    DIV_ITER,
    DIV_SIGN,
    DIV_WAIT,
    DIV_WRITE
  } div_state_e;

  // ==========================================================================
  // CONTROL
  // ==========================================================================
  div_state_e state_q;
  div_state_e state_d;
  fxu_tag_t   tag_q;
  div_op_e    op_q;
  count_t     count_q;
  logic       skip_iterations;
  logic       abort;

  assign abort = (state_q != DIV_IDLE) && (flush_i || uop_younger(
      tag_q.gct, tag_q.slot, redirect_i
  ));

  logic word_op;
  logic signed_op;
  logic rem_op;

  assign word_op = is_word(op_q);
  assign signed_op = is_signed(op_q);
  assign rem_op    = (op_q == DIV_REM) || (op_q == DIV_REMU) || (op_q == DIV_REMW) || (op_q == DIV_REMUW);

  function automatic logic is_word(div_op_e op);
    return (op == DIV_DIVW) || (op == DIV_DIVUW) || (op == DIV_REMW) || (op == DIV_REMUW);
  endfunction

  function automatic logic is_signed(div_op_e op);
    return (op == DIV_DIV) || (op == DIV_REM) || (op == DIV_DIVW) || (op == DIV_REMW);
  endfunction

  // SIGN claims the write slot itself, so a free slot costs no WAIT cycle
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      DIV_IDLE:  if (start_i) state_d = DIV_ABS;
      DIV_ABS:   state_d = DIV_NORM;
      DIV_NORM:  state_d = skip_iterations ? DIV_SIGN : DIV_ITER;
      DIV_ITER:  if (count_q <= count_t'(1)) state_d = DIV_SIGN;
      DIV_SIGN:  state_d = slot_free_i ? DIV_WRITE : DIV_WAIT;
      DIV_WAIT:  if (slot_free_i) state_d = DIV_WRITE;
      DIV_WRITE: state_d = DIV_IDLE;
      default:   state_d = DIV_IDLE;
    endcase
    if (abort) begin
      state_d = DIV_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DIV_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i && (state_q == DIV_IDLE)) begin
      tag_q <= tag_i;
      op_q  <= div_op_e'(op_i);
    end
  end

  assign busy_o    = (state_q != DIV_IDLE);
  assign ready_o   = (state_q == DIV_SIGN) || (state_q == DIV_WAIT);
  assign writing_o = (state_q == DIV_WRITE);
  assign tag_o     = tag_q;

  // ==========================================================================
  // OPERANDS AND MAGNITUDES
  // ==========================================================================
  // Word forms are extended to 64 bits first, so one datapath serves both
  xlen_t dividend_q;
  xlen_t divisor_q;
  logic negative_quotient_q;
  logic negative_remainder_q;
  logic divide_by_zero_q;

  div_op_e start_op;
  xlen_t start_a;
  xlen_t start_b;

  assign start_op = div_op_e'(op_i);

  always_comb begin
    start_a = src_a_i;
    start_b = src_b_i;
    if (is_word(start_op)) begin
      start_a = is_signed(start_op) ? {{32{src_a_i[31]}}, src_a_i[31:0]} : {32'b0, src_a_i[31:0]};
      start_b = is_signed(start_op) ? {{32{src_b_i[31]}}, src_b_i[31:0]} : {32'b0, src_b_i[31:0]};
    end
  end

  // The negations and the divisor times three are prefix sums, to keep
  // their carry chains short
  xlen_t dividend_negated;
  xlen_t divisor_negated;
  xlen_t dividend_magnitude;

  assign dividend_negated   = prefix_sum(~dividend_q, '0, 1'b1);
  assign divisor_negated    = prefix_sum(~divisor_q, '0, 1'b1);
  assign dividend_magnitude = (signed_op && dividend_q[XLEN-1]) ? dividend_negated : dividend_q;

  // ==========================================================================
  // LEADING ZERO DIGITS
  // ==========================================================================
  // The count is a tree over the 32 radix-4 digits of the magnitude, one
  // level per halving. It follows the negation in ABS, because the cycle
  // that captures the operands already ends in the bypass mux.
  count_t zero_digits_q;  // 0 to 32

  function automatic count_t leading_zero_digits(xlen_t value);
    logic [DIGIT_LEVELS:0][DIGITS-1:0]                   node_zero;
    logic [DIGIT_LEVELS:0][DIGITS-1:0][DIGIT_LEVELS-1:0] node_count;
    node_zero  = '0;
    node_count = '0;
    for (int digit = 0; digit < DIGITS; digit++) begin
      node_zero[0][digit] = (value[2*digit+:2] == 2'b00);
    end
    for (int level = 1; level <= DIGIT_LEVELS; level++) begin
      for (int node = 0; node < (DIGITS >> level); node++) begin
        node_zero[level][node] = node_zero[level-1][2*node+1] && node_zero[level-1][2*node];
        if (node_zero[level-1][2*node+1]) begin
          node_count[level][node] = node_count[level-1][2*node] | DIGIT_LEVELS'(1 << (level - 1));
        end else begin
          node_count[level][node] = node_count[level-1][2*node+1];
        end
      end
    end
    return node_zero[DIGIT_LEVELS][0] ? count_t'(DIGITS) : count_t'(node_count[DIGIT_LEVELS][0]);
  endfunction

  // ==========================================================================
  // ITERATION
  // ==========================================================================
  xlen_t          quotient_q;  // dividend bits shift out, quotient digits shift in
  partial_t       divisor_1_q;
  partial_t       divisor_2_q;
  partial_t       divisor_3_q;

  partial_t       shifted;
  partial_t       minus_1;
  partial_t       minus_2;
  partial_t       minus_3;
  partial_t       dividend_minus_divisor;
  logic     [1:0] digit;
  logic     [3:0] pick;

  // The remainder is kept as its four candidates and a one-hot pick, and
  // the candidates are merged at the start of the next cycle. The digit
  // decision comes at the end of the subtracts and now drives six flops
  // instead of a 64-bit mux, whose fan-out synthesis leaves unbuffered.
  // A kept remainder is below the divisor, so the top bits of a candidate
  // are zero and are not stored.
  xlen_t    [3:0] candidate_q;
  logic     [3:0] pick_q;
  xlen_t          remainder;

  always_comb begin
    remainder = '0;
    for (int k = 0; k < 4; k++) begin
      remainder = remainder | ({XLEN{pick_q[k]}} & candidate_q[k]);
    end
  end

  assign shifted = {1'b0, remainder, quotient_q[XLEN-1:XLEN-2]};
  // The subtracts are Sklansky prefix sums, because the sign of each one
  // picks the digit and a carry chain of 67 bits does not fit the cycle
  localparam int unsigned SUBTRACT_LEVELS = $clog2(PARTIAL_W);

  function automatic partial_t add(partial_t a, partial_t b, logic carry_in);
    partial_t propagate;
    partial_t generate_group;
    partial_t propagate_group;
    propagate         = a ^ b;
    generate_group    = a & b;
    propagate_group   = propagate;
    generate_group[0] = generate_group[0] || (propagate[0] && carry_in);
    for (int level = 0; level < SUBTRACT_LEVELS; level++) begin
      for (int i = 0; i < PARTIAL_W; i++) begin
        if (((i >> level) & 1) == 1) begin
          logic [SUBTRACT_LEVELS-1:0] j;
          j                  = SUBTRACT_LEVELS'(((i >> level) << level) - 1);
          generate_group[i]  = generate_group[i] || (propagate_group[i] && generate_group[j]);
          propagate_group[i] = propagate_group[i] && propagate_group[j];
        end
      end
    end
    return propagate ^ {generate_group[PARTIAL_W-2:0], carry_in};
  endfunction

  function automatic partial_t subtract(partial_t minuend, partial_t subtrahend);
    return add(minuend, ~subtrahend, 1'b1);
  endfunction

  assign minus_1 = subtract(shifted, divisor_1_q);
  assign minus_2 = subtract(shifted, divisor_2_q);
  assign minus_3 = subtract(shifted, divisor_3_q);

  always_comb begin
    pick[3] = !minus_3[PARTIAL_W-1];
    pick[2] = minus_3[PARTIAL_W-1] && !minus_2[PARTIAL_W-1];
    pick[1] = minus_3[PARTIAL_W-1] && minus_2[PARTIAL_W-1] && !minus_1[PARTIAL_W-1];
    pick[0] = minus_3[PARTIAL_W-1] && minus_2[PARTIAL_W-1] && minus_1[PARTIAL_W-1];
    digit   = {pick[3] || pick[2], pick[3] || pick[1]};
  end

  // A divisor above the dividend gives quotient 0 and the dividend as the
  // remainder, and a divide by zero takes its result from SIGN alone, so
  // both leave out ITER
  assign dividend_minus_divisor = subtract({3'b0, dividend_q}, divisor_1_q);
  assign skip_iterations = divide_by_zero_q || dividend_minus_divisor[PARTIAL_W-1];

  // ==========================================================================
  // RESULT
  // ==========================================================================
  xlen_t magnitude;
  logic  negate;
  xlen_t corrected;
  xlen_t selected;
  xlen_t result_q;

  assign magnitude = rem_op ? remainder : quotient_q;
  assign negate    = rem_op ? negative_remainder_q : negative_quotient_q;
  assign corrected = negate ? prefix_sum(~magnitude, '0, 1'b1) : magnitude;

  always_comb begin
    if (divide_by_zero_q) begin
      selected = rem_op ? divisor_q : '1;
    end else begin
      selected = corrected;
    end
    if (word_op) begin
      selected = {{32{selected[31]}}, selected[31:0]};
    end
  end

  // ==========================================================================
  // DATAPATH REGISTERS
  // ==========================================================================
  // divisor_q holds the original dividend after ABS, because a divide by
  // zero returns it as the remainder.
  always_ff @(posedge clk_i) begin
    unique case (state_q)
      DIV_IDLE: begin
        if (start_i) begin
          dividend_q <= start_a;
          divisor_q  <= start_b;
        end
      end
      DIV_ABS: begin
        negative_quotient_q <= signed_op && (dividend_q[XLEN-1] ^ divisor_q[XLEN-1]);
        negative_remainder_q <= signed_op && dividend_q[XLEN-1];
        divide_by_zero_q <= (divisor_q == '0);
        dividend_q <= dividend_magnitude;
        divisor_1_q <= {3'b0, (signed_op && divisor_q[XLEN-1]) ? divisor_negated : divisor_q};
        divisor_q <= dividend_q;
        zero_digits_q <= leading_zero_digits(dividend_magnitude);
      end
      DIV_NORM: begin
        divisor_2_q <= {divisor_1_q[PARTIAL_W-2:0], 1'b0};
        divisor_3_q <= add(divisor_1_q, {divisor_1_q[PARTIAL_W-2:0], 1'b0}, 1'b0);
        pick_q      <= 4'b0001;
        count_q     <= count_t'(DIGITS) - zero_digits_q;
        if (skip_iterations) begin
          candidate_q <= {{(3 * XLEN) {1'b0}}, dividend_q};
          quotient_q  <= '0;
        end else begin
          candidate_q <= '0;
          quotient_q  <= dividend_q << {zero_digits_q[COUNT_W-2:0], 1'b0};
        end
      end
      DIV_ITER: begin
        candidate_q <= {minus_3[XLEN-1:0], minus_2[XLEN-1:0], minus_1[XLEN-1:0],
                        shifted[XLEN-1:0]};
        pick_q      <= pick;
        quotient_q  <= {quotient_q[XLEN-3:0], digit};
        count_q     <= count_q - 1'b1;
      end
      DIV_SIGN: begin
        result_q <= selected;
      end
      default: begin
      end
    endcase
  end

  // ==========================================================================
  // WAKEUP AND WRITE
  // ==========================================================================
  // The wakeup goes out in the cycle the write slot is claimed, which is
  // WAKE_AHEAD cycles before the WB register holds the result.
  always_comb begin
    wakeup_o       = '0;
    wakeup_o.valid = ready_o && slot_free_i && !abort;
    wakeup_o.preg  = tag_q.dst_valid ? tag_q.pdst : '0;
  end

  always_comb begin
    result_o       = '0;
    result_o.valid = (state_q == DIV_WRITE) && !abort;
    result_o.write = result_o.valid && tag_q.dst_valid;
    result_o.pdst  = tag_q.pdst;
    result_o.data  = result_q;
    result_o.gct   = tag_q.gct;
    result_o.slot  = tag_q.slot;
  end

endmodule

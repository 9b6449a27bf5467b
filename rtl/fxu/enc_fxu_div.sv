// Radix-4 SRT divider of FX0 with two quotient digits a cycle.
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

  localparam int unsigned COUNT_W = $clog2(XLEN) + 1;
  localparam int unsigned ZERO_LEVELS = $clog2(XLEN);
  localparam int unsigned FRACTION_W = XLEN + 5;
  localparam int unsigned PARTIAL_W = FRACTION_W + 3;  // sign, two integer bits, fraction
  localparam int unsigned PARTIAL_LEVELS = $clog2(PARTIAL_W);
  localparam int unsigned ESTIMATE_W = 7;
  localparam int unsigned CYCLES_W = 4;

  typedef logic [PARTIAL_W-1:0] partial_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [ESTIMATE_W-1:0] estimate_t;

  typedef enum logic [2:0] {
    DIV_IDLE,
    DIV_NORM,
    DIV_ITER,
    DIV_SIGN,
    DIV_WAIT,
    DIV_WRITE
  } div_state_e;

  // One-hot quotient digit, zero when no bit is set
  typedef struct packed {
    logic plus_2;
    logic plus_1;
    logic minus_1;
    logic minus_2;
  } digit_t;

  typedef struct packed {
    partial_t sum_vector;
    partial_t carry_vector;
  } remainder_t;

  typedef struct packed {
    xlen_t quotient;
    xlen_t quotient_minus_1;
  } quotient_t;

  // ==========================================================================
  // CONTROL
  // ==========================================================================
  div_state_e                state_q;
  div_state_e                state_d;
  fxu_tag_t                  tag_q;
  div_op_e                   op_q;
  logic       [CYCLES_W-1:0] cycles_left_q;  // ITER cycles after this one
  logic                      shortcut;
  logic                      abort;

  assign abort = (state_q != DIV_IDLE) && (flush_i || uop_younger(
      tag_q.gct, tag_q.slot, redirect_i
  ));

  logic word_op;
  logic rem_op;

  assign word_op = is_word(op_q);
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
      DIV_IDLE:  if (start_i) state_d = DIV_NORM;
      DIV_NORM:  state_d = shortcut ? DIV_SIGN : DIV_ITER;
      DIV_ITER:  if (cycles_left_q == '0) state_d = DIV_SIGN;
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
  // OPERANDS
  // ==========================================================================
  // Word forms are extended to 64 bits first, so one datapath serves both
  xlen_t   dividend_q;  // as given, returned by the shortcuts
  xlen_t   divisor_q;  // as given, then normalized in NORM
  logic    dividend_negative_q;
  logic    divisor_negative_q;

  div_op_e start_op;
  xlen_t   start_a;
  xlen_t   start_b;

  assign start_op = div_op_e'(op_i);

  always_comb begin
    start_a = src_a_i;
    start_b = src_b_i;
    if (is_word(start_op)) begin
      start_a = is_signed(start_op) ? {{32{src_a_i[31]}}, src_a_i[31:0]} : {32'b0, src_a_i[31:0]};
      start_b = is_signed(start_op) ? {{32{src_b_i[31]}}, src_b_i[31:0]} : {32'b0, src_b_i[31:0]};
    end
  end

  // ==========================================================================
  // ARITHMETIC HELPERS
  // ==========================================================================
  // Sklansky prefix sum over the width of the partial remainder
  function automatic partial_t add(partial_t a, partial_t b, logic carry_in);
    partial_t propagate;
    partial_t generate_group;
    partial_t propagate_group;
    propagate         = a ^ b;
    generate_group    = a & b;
    propagate_group   = propagate;
    generate_group[0] = generate_group[0] || (propagate[0] && carry_in);
    for (int level = 0; level < PARTIAL_LEVELS; level++) begin
      for (int i = 0; i < PARTIAL_W; i++) begin
        if (((i >> level) & 1) == 1) begin
          logic [PARTIAL_LEVELS-1:0] j;
          j                  = PARTIAL_LEVELS'(((i >> level) << level) - 1);
          generate_group[i]  = generate_group[i] || (propagate_group[i] && generate_group[j]);
          propagate_group[i] = propagate_group[i] && propagate_group[j];
        end
      end
    end
    return propagate ^ {generate_group[PARTIAL_W-2:0], carry_in};
  endfunction

  // Tree over the bits, one level per halving, so the depth does not
  // depend on where the first one is
  function automatic count_t leading_zeros(xlen_t value);
    logic [ZERO_LEVELS:0][XLEN-1:0]                  node_zero;
    logic [ZERO_LEVELS:0][XLEN-1:0][ZERO_LEVELS-1:0] node_count;
    node_zero  = '0;
    node_count = '0;
    for (int bit_index = 0; bit_index < XLEN; bit_index++) begin
      node_zero[0][bit_index] = !value[bit_index];
    end
    for (int level = 1; level <= ZERO_LEVELS; level++) begin
      for (int node = 0; node < (XLEN >> level); node++) begin
        node_zero[level][node] = node_zero[level-1][2*node+1] && node_zero[level-1][2*node];
        if (node_zero[level-1][2*node+1]) begin
          node_count[level][node] = node_count[level-1][2*node] | ZERO_LEVELS'(1 << (level - 1));
        end else begin
          node_count[level][node] = node_count[level-1][2*node+1];
        end
      end
    end
    return node_zero[ZERO_LEVELS][0] ? count_t'(XLEN) : count_t'(node_count[ZERO_LEVELS][0]);
  endfunction

  // ==========================================================================
  // NORMALIZATION
  // ==========================================================================
  xlen_t    dividend_magnitude;
  xlen_t    divisor_magnitude;
  count_t   dividend_zeros;
  count_t   divisor_zeros;
  logic     [COUNT_W-2:0] zeros_difference;  // d, 0 to 63 when not a shortcut
  partial_t magnitude_difference;
  logic     divide_by_zero;
  xlen_t    dividend_normalized;
  xlen_t    divisor_normalized;
  partial_t first_sum;
  partial_t first_carry;

  // The signs are taken at the start, so that the negate selects in NORM
  // come straight from a register and not through the op decode.
  assign dividend_magnitude = dividend_negative_q ? prefix_sum(~dividend_q, '0, 1'b1) : dividend_q;
  assign divisor_magnitude = divisor_negative_q ? prefix_sum(~divisor_q, '0, 1'b1) : divisor_q;

  assign dividend_zeros = leading_zeros(dividend_magnitude);
  assign divisor_zeros = leading_zeros(divisor_magnitude);
  assign zeros_difference = (COUNT_W - 1)'(divisor_zeros - dividend_zeros);

  assign magnitude_difference = add(
      {8'b0, dividend_magnitude}, ~{8'b0, divisor_magnitude}, 1'b1
  );
  assign divide_by_zero = (divisor_q == '0);
  assign shortcut = divide_by_zero || magnitude_difference[PARTIAL_W-1];

  assign dividend_normalized = dividend_magnitude << dividend_zeros;
  assign divisor_normalized = divisor_magnitude << divisor_zeros;

  // The loop always runs an even number of digits, so the dividend enters
  // 4 - (d mod 4) bits below the divisor. Half the divisor is taken off the
  // first remainder to keep it within two thirds of the divisor, and the
  // first digit adds it back. Its +1 goes in the dividend's free low bit.
  always_comb begin
    unique case (zeros_difference[1:0])
      2'd0: first_sum = {7'b0, dividend_normalized, 1'b1};
      2'd1: first_sum = {6'b0, dividend_normalized, 2'b01};
      2'd2: first_sum = {5'b0, dividend_normalized, 3'b001};
      default: first_sum = {4'b0, dividend_normalized, 4'b0001};
    endcase
  end

  assign first_carry = ~{4'b0, divisor_normalized, 4'b0};

  // ==========================================================================
  // DIGIT SELECTION
  // ==========================================================================
  // Thresholds in sixteenths for digits 2, 1, 0 and -1, by the three
  // divisor bits below the leading one
  function automatic logic [3:0][ESTIMATE_W-1:0] thresholds(logic [2:0] interval);
    unique case (interval)
      3'd0: return {ESTIMATE_W'(12), ESTIMATE_W'(4), ESTIMATE_W'(-4), ESTIMATE_W'(-13)};
      3'd1: return {ESTIMATE_W'(14), ESTIMATE_W'(4), ESTIMATE_W'(-6), ESTIMATE_W'(-15)};
      3'd2: return {ESTIMATE_W'(15), ESTIMATE_W'(4), ESTIMATE_W'(-6), ESTIMATE_W'(-16)};
      3'd3: return {ESTIMATE_W'(16), ESTIMATE_W'(4), ESTIMATE_W'(-6), ESTIMATE_W'(-18)};
      3'd4: return {ESTIMATE_W'(18), ESTIMATE_W'(6), ESTIMATE_W'(-8), ESTIMATE_W'(-20)};
      3'd5: return {ESTIMATE_W'(20), ESTIMATE_W'(6), ESTIMATE_W'(-8), ESTIMATE_W'(-20)};
      3'd6: return {ESTIMATE_W'(20), ESTIMATE_W'(8), ESTIMATE_W'(-8), ESTIMATE_W'(-22)};
      default: return {ESTIMATE_W'(24), ESTIMATE_W'(8), ESTIMATE_W'(-8), ESTIMATE_W'(-24)};
    endcase
  endfunction

  // The estimate is the top seven bits of 4w, three integer and four
  // fraction bits, added from the two vectors
  function automatic digit_t select_digit(remainder_t remainder, logic [3:0][ESTIMATE_W-1:0] limit);
    estimate_t    estimate;
    logic   [3:0] at_least;
    digit_t       digit;
    estimate = remainder.sum_vector[PARTIAL_W-3-:ESTIMATE_W]
             + remainder.carry_vector[PARTIAL_W-3-:ESTIMATE_W];
    for (int k = 0; k < 4; k++) begin
      at_least[k] = $signed(estimate) >= $signed(limit[k]);
    end
    digit.plus_2  = at_least[3];
    digit.plus_1  = at_least[2] && !at_least[3];
    digit.minus_1 = at_least[0] && !at_least[1];
    digit.minus_2 = !at_least[0];
    return digit;
  endfunction

  // ==========================================================================
  // RECURRENCE
  // ==========================================================================
  // One step is 4w - qD with one row of full adders. A positive digit
  // adds the inverted multiple, and its +1 fills the carry's low bit.
  function automatic remainder_t srt_step(remainder_t remainder, digit_t digit, partial_t divisor);
    partial_t   shifted_sum;
    partial_t   shifted_carry;
    partial_t   multiple;
    logic       [PARTIAL_W-2:0] majority;  // the top carry leaves the 72 bits
    remainder_t next;
    shifted_sum = remainder.sum_vector << 2;
    shifted_carry = remainder.carry_vector << 2;
    multiple = ({PARTIAL_W{digit.plus_2}} & ~(divisor << 1))
             | ({PARTIAL_W{digit.plus_1}} & ~divisor)
             | ({PARTIAL_W{digit.minus_1}} & divisor)
             | ({PARTIAL_W{digit.minus_2}} & (divisor << 1));
    majority = (shifted_sum[PARTIAL_W-2:0] & shifted_carry[PARTIAL_W-2:0])
             | (shifted_sum[PARTIAL_W-2:0] & multiple[PARTIAL_W-2:0])
             | (shifted_carry[PARTIAL_W-2:0] & multiple[PARTIAL_W-2:0]);
    next.sum_vector = shifted_sum ^ shifted_carry ^ multiple;
    next.carry_vector = {majority, digit.plus_2 || digit.plus_1};
    return next;
  endfunction

  // On-the-fly conversion into Q and Q - 1. The first digit carries the
  // half divisor taken off the first remainder, so it counts two more.
  function automatic quotient_t convert(quotient_t current, digit_t digit, logic first);
    quotient_t next;
    logic      [XLEN-3:0] upper;
    logic      [XLEN-3:0] upper_minus_1;
    upper = current.quotient[XLEN-3:0];
    upper_minus_1 = current.quotient_minus_1[XLEN-3:0];
    if (first) begin
      unique case (1'b1)
        digit.plus_2:  next = '{quotient: XLEN'(4), quotient_minus_1: XLEN'(3)};
        digit.plus_1:  next = '{quotient: XLEN'(3), quotient_minus_1: XLEN'(2)};
        digit.minus_1: next = '{quotient: XLEN'(1), quotient_minus_1: XLEN'(0)};
        digit.minus_2: next = '{quotient: XLEN'(0), quotient_minus_1: '1};
        default:       next = '{quotient: XLEN'(2), quotient_minus_1: XLEN'(1)};
      endcase
    end else begin
      unique case (1'b1)
        digit.plus_2: begin
          next = '{quotient: {upper, 2'd2}, quotient_minus_1: {upper, 2'd1}};
        end
        digit.plus_1: begin
          next = '{quotient: {upper, 2'd1}, quotient_minus_1: {upper, 2'd0}};
        end
        digit.minus_1: begin
          next = '{quotient: {upper_minus_1, 2'd3}, quotient_minus_1: {upper_minus_1, 2'd2}};
        end
        digit.minus_2: begin
          next = '{quotient: {upper_minus_1, 2'd2}, quotient_minus_1: {upper_minus_1, 2'd1}};
        end
        default: begin
          next = '{quotient: {upper, 2'd0}, quotient_minus_1: {upper_minus_1, 2'd3}};
        end
      endcase
    end
    return next;
  endfunction

  remainder_t remainder_q;
  quotient_t quotient_q;
  logic first_q;
  logic [COUNT_W-2:0] divisor_zeros_q;
  partial_t divisor_partial;
  logic [3:0][ESTIMATE_W-1:0] limit;

  digit_t digit_1;
  digit_t digit_2;
  remainder_t remainder_1;
  remainder_t remainder_2;
  quotient_t quotient_1;
  quotient_t quotient_2;

  assign divisor_partial = {3'b0, divisor_q, 5'b0};
  assign limit = thresholds(divisor_q[XLEN-2-:3]);

  // Two steps a cycle, the second selecting on the first one's vectors
  assign digit_1 = select_digit(remainder_q, limit);
  assign remainder_1 = srt_step(remainder_q, digit_1, divisor_partial);
  assign digit_2 = select_digit(remainder_1, limit);
  assign remainder_2 = srt_step(remainder_1, digit_2, divisor_partial);

  assign quotient_1 = convert(quotient_q, digit_1, first_q);
  assign quotient_2 = convert(quotient_1, digit_2, 1'b0);

  // ==========================================================================
  // RESULT
  // ==========================================================================
  // A negative remainder takes the divisor back and the quotient one less.
  // Both sums are formed at once, so the sign only drives the pick.
  partial_t remainder_sum;
  partial_t restored_sum;
  logic     [PARTIAL_W-2:0] restored_majority;
  partial_t restored_carry;
  // verilator lint_off UNUSEDSIGNAL
  // Only the integer bits are read, and the sign only through the sum
  partial_t remainder_final;
  // verilator lint_on UNUSEDSIGNAL
  logic     remainder_negative;
  xlen_t    remainder_magnitude;
  xlen_t    magnitude_q;
  logic     negative_quotient_q;
  logic     negative_remainder_q;
  logic     divide_by_zero_q;
  logic     shortcut_q;

  assign remainder_sum = add(remainder_q.sum_vector, remainder_q.carry_vector, 1'b0);
  assign restored_sum = remainder_q.sum_vector ^ remainder_q.carry_vector ^ divisor_partial;
  assign restored_majority =
      (remainder_q.sum_vector[PARTIAL_W-2:0] & remainder_q.carry_vector[PARTIAL_W-2:0])
      | (remainder_q.sum_vector[PARTIAL_W-2:0] & divisor_partial[PARTIAL_W-2:0])
      | (remainder_q.carry_vector[PARTIAL_W-2:0] & divisor_partial[PARTIAL_W-2:0]);
  assign restored_carry = {restored_majority, 1'b0};
  assign remainder_negative = remainder_sum[PARTIAL_W-1];
  assign remainder_final = remainder_negative ? add(restored_sum, restored_carry, 1'b0) :
      remainder_sum;
  assign remainder_magnitude = remainder_final[FRACTION_W-1-:XLEN] >> divisor_zeros_q;

  xlen_t magnitude_result;
  assign magnitude_result = rem_op ? remainder_magnitude :
      (remainder_negative ? quotient_q.quotient_minus_1 : quotient_q.quotient);

  logic  negate;
  xlen_t corrected;
  xlen_t selected;

  assign negate    = rem_op ? negative_remainder_q : negative_quotient_q;
  assign corrected = negate ? prefix_sum(~magnitude_q, '0, 1'b1) : magnitude_q;

  always_comb begin
    if (shortcut_q) begin
      selected = rem_op ? dividend_q : {XLEN{divide_by_zero_q}};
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
  always_ff @(posedge clk_i) begin
    unique case (state_q)
      DIV_IDLE: begin
        if (start_i) begin
          dividend_q <= start_a;
          divisor_q  <= start_b;
          dividend_negative_q <= is_signed(start_op) && start_a[XLEN-1];
          divisor_negative_q <= is_signed(start_op) && start_b[XLEN-1];
        end
      end
      DIV_NORM: begin
        negative_quotient_q <= dividend_negative_q ^ divisor_negative_q;
        negative_remainder_q <= dividend_negative_q;
        divide_by_zero_q <= divide_by_zero;
        shortcut_q <= shortcut;
        divisor_q <= divisor_normalized;
        divisor_zeros_q <= divisor_zeros[COUNT_W-2:0];
        cycles_left_q <= zeros_difference[CYCLES_W+1:2];
        remainder_q <= '{sum_vector: first_sum, carry_vector: first_carry};
        quotient_q <= '0;
        first_q <= 1'b1;
      end
      DIV_ITER: begin
        remainder_q   <= remainder_2;
        quotient_q    <= quotient_2;
        first_q       <= 1'b0;
        cycles_left_q <= cycles_left_q - 1'b1;
      end
      DIV_SIGN: begin
        magnitude_q <= magnitude_result;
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
    result_o.data  = selected;
    result_o.gct   = tag_q.gct;
    result_o.slot  = tag_q.slot;
  end

endmodule

// Three-stage 64 x 64 multiplier of FX0: partial products, carry-save sum, final add.
module enc_fxu_mul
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
  output logic        stage1_valid_o,
  output logic        stage2_valid_o,
  output fxu_tag_t    stage2_tag_o,
  output fxu_result_t result_o
);

  // Partial products are 16 x 8 bits, short enough to follow the operand
  // bypass mux within one cycle
  localparam int unsigned DIGIT_A_W = 16;
  localparam int unsigned DIGIT_B_W = 8;
  localparam int unsigned DIGITS_A = XLEN / DIGIT_A_W;
  localparam int unsigned DIGITS_B = XLEN / DIGIT_B_W;
  localparam int unsigned PARTIALS = DIGITS_A * DIGITS_B;
  localparam int unsigned PRODUCT_W = 2 * XLEN;
  localparam int unsigned NUM_TERMS = PARTIALS + 3;
  localparam int unsigned POOL = 3 * NUM_TERMS - 4;
  localparam int unsigned PARTIAL_W = DIGIT_A_W + DIGIT_B_W;
  localparam int unsigned ROW_POOL = 3 * DIGIT_B_W - 4;
  localparam int unsigned PARTIAL_LEVELS = $clog2(PARTIAL_W);

  typedef logic [PARTIAL_W-1:0] partial_t;
  typedef logic [PRODUCT_W-1:0] wide_t;

  // ==========================================================================
  // STAGE 1: PARTIAL PRODUCTS
  // ==========================================================================
  // Operands are multiplied as unsigned. A negative signed operand is
  // corrected by subtracting the other operand from the upper half.
  logic                    sign_a;
  logic                    sign_b;
  partial_t [PARTIALS-1:0] partial_d;

  always_comb begin
    unique case (mul_op_e'(op_i))
      MUL_MULH: begin
        sign_a = 1'b1;
        sign_b = 1'b1;
      end
      MUL_MULHSU: begin
        sign_a = 1'b1;
        sign_b = 1'b0;
      end
      default: begin
        sign_a = 1'b0;
        sign_b = 1'b0;
      end
    endcase
  end

  // Each digit product is written out as rows, a carry-save tree and a
  // prefix add, because synthesis builds the plain product as a ripple
  // array that does not fit behind the bypass mux.
  function automatic partial_t digit_product(logic [DIGIT_A_W-1:0] a, logic [DIGIT_B_W-1:0] b);
    partial_t row[ROW_POOL];
    partial_t propagate;
    partial_t generate_group;
    partial_t propagate_group;

    // ROWS
    for (int k = 0; k < DIGIT_B_W; k++) begin
      row[k] = b[k] ? (partial_t'(a) << k) : '0;
    end
    for (int k = DIGIT_B_W; k < ROW_POOL; k++) begin
      row[k] = '0;
    end

    // CARRY-SAVE TREE
    for (int k = 0; k < DIGIT_B_W - 2; k++) begin
      row[DIGIT_B_W+2*k] = row[3*k] ^ row[3*k+1] ^ row[3*k+2];
      row[DIGIT_B_W+2*k+1] = ((row[3*k] & row[3*k+1]) | (row[3*k] & row[3*k+2])
                           | (row[3*k+1] & row[3*k+2])) << 1;
    end

    // PREFIX ADD
    propagate       = row[ROW_POOL-2] ^ row[ROW_POOL-1];
    generate_group  = row[ROW_POOL-2] & row[ROW_POOL-1];
    propagate_group = propagate;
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
    return propagate ^ {generate_group[PARTIAL_W-2:0], 1'b0};
  endfunction

  always_comb begin
    for (int i = 0; i < DIGITS_A; i++) begin
      for (int j = 0; j < DIGITS_B; j++) begin
        partial_d[i*DIGITS_B+j] =
            digit_product(src_a_i[i*DIGIT_A_W+:DIGIT_A_W], src_b_i[j*DIGIT_B_W+:DIGIT_B_W]);
      end
    end
  end

  logic                    stage1_valid_q;
  op_t                     stage1_op_q;
  fxu_tag_t                stage1_tag_q;
  partial_t [PARTIALS-1:0] stage1_partial_q;
  xlen_t                   stage1_fix_a_q;
  xlen_t                   stage1_fix_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      stage1_op_q      <= op_i;
      stage1_tag_q     <= tag_i;
      stage1_partial_q <= partial_d;
      stage1_fix_a_q   <= (sign_a && src_a_i[XLEN-1]) ? src_b_i : '0;
      stage1_fix_b_q   <= (sign_b && src_b_i[XLEN-1]) ? src_a_i : '0;
    end
  end

  logic stage1_live;

  assign stage1_live = stage1_valid_q && !flush_i && !uop_younger(
      stage1_tag_q.gct, stage1_tag_q.slot, redirect_i
  );

  // ==========================================================================
  // STAGE 2: CARRY-SAVE SUM
  // ==========================================================================
  wide_t [NUM_TERMS-1:0] term;
  wide_t                 save_sum_d;
  wide_t                 save_carry_d;

  always_comb begin
    for (int i = 0; i < DIGITS_A; i++) begin
      for (int j = 0; j < DIGITS_B; j++) begin
        term[i*DIGITS_B+j] = wide_t'(stage1_partial_q[i*DIGITS_B+j])
                          << (DIGIT_A_W * i + DIGIT_B_W * j);
      end
    end

    // Two's complement of each correction: inverted here, plus one each below
    term[PARTIALS]   = {~stage1_fix_a_q, {XLEN{1'b0}}};
    term[PARTIALS+1] = {~stage1_fix_b_q, {XLEN{1'b0}}};
    term[PARTIALS+2] = {{(XLEN - 2) {1'b0}}, 2'd2, {XLEN{1'b0}}};
  end

  // Carry-save tree: each 3:2 step takes the three oldest vectors of the
  // pool and appends its sum and carry, which reduces level by level.
  always_comb begin
    wide_t pool[POOL];
    for (int t = 0; t < NUM_TERMS; t++) begin
      pool[t] = term[t];
    end
    for (int k = NUM_TERMS; k < POOL; k++) begin
      pool[k] = '0;
    end
    for (int k = 0; k < NUM_TERMS - 2; k++) begin
      pool[NUM_TERMS+2*k] = pool[3*k] ^ pool[3*k+1] ^ pool[3*k+2];
      pool[NUM_TERMS+2*k+1] = ((pool[3*k] & pool[3*k+1]) | (pool[3*k] & pool[3*k+2])
                             | (pool[3*k+1] & pool[3*k+2])) << 1;
    end
    save_sum_d   = pool[POOL-2];
    save_carry_d = pool[POOL-1];
  end

  logic     stage2_valid_q;
  op_t      stage2_op_q;
  fxu_tag_t stage2_tag_q;
  wide_t    stage2_sum_q;
  wide_t    stage2_carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_valid_q <= 1'b0;
    end else begin
      stage2_valid_q <= stage1_live;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage1_live) begin
      stage2_op_q    <= stage1_op_q;
      stage2_tag_q   <= stage1_tag_q;
      stage2_sum_q   <= save_sum_d;
      stage2_carry_q <= save_carry_d;
    end
  end

  assign stage1_valid_o = stage1_live;
  assign stage2_valid_o = stage2_valid_q;
  assign stage2_tag_o   = stage2_tag_q;

  // ==========================================================================
  // STAGE 3: FINAL ADD AND SELECT
  // ==========================================================================
  wide_t product;
  xlen_t product_select;
  logic  stage2_live;

  // Two 64-bit prefix sums, the upper one taking the carry of the lower,
  // because synthesis builds the plain 128-bit add as a long carry chain
  xlen_t product_low;
  logic  carry_middle;

  assign product_low  = prefix_sum(stage2_sum_q[XLEN-1:0], stage2_carry_q[XLEN-1:0], 1'b0);
  assign carry_middle = (stage2_sum_q[XLEN-1] & stage2_carry_q[XLEN-1])
                      | ((stage2_sum_q[XLEN-1] | stage2_carry_q[XLEN-1])
                         & (product_low[XLEN-1] ^ stage2_sum_q[XLEN-1] ^ stage2_carry_q[XLEN-1]));
  assign product      = {prefix_sum(stage2_sum_q[PRODUCT_W-1:XLEN], stage2_carry_q[PRODUCT_W-1:XLEN],
                                    carry_middle), product_low};
  assign stage2_live = stage2_valid_q && !flush_i && !uop_younger(
      stage2_tag_q.gct, stage2_tag_q.slot, redirect_i
  );

  always_comb begin
    unique case (mul_op_e'(stage2_op_q))
      MUL_MUL:  product_select = product[XLEN-1:0];
      MUL_MULW: product_select = {{32{product[31]}}, product[31:0]};
      default:  product_select = product[PRODUCT_W-1:XLEN];
    endcase
  end

  always_comb begin
    result_o       = '0;
    result_o.valid = stage2_live;
    result_o.write = stage2_live && stage2_tag_q.dst_valid;
    result_o.pdst  = stage2_tag_q.pdst;
    result_o.data  = product_select;
    result_o.gct   = stage2_tag_q.gct;
    result_o.slot  = stage2_tag_q.slot;
  end

endmodule

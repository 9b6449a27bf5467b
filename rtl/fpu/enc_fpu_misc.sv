// Short FP pipe datapath: moves, sign injection, classify, compares and min/max.
module enc_fpu_misc
  import enc_pkg::*;
(
  input  fp_op_e       op_i,
  input  logic   [2:0] double_i,       // copies of the format: source 1, source 2, result
  input  xlen_t        src_a_i,        // FP register values as stored
  input  xlen_t        src_b_i,
  input  xlen_t        int_operand_i,  // integer source of FMV.W.X and FMV.D.X
  output xlen_t        result_o,
  output logic   [4:0] fflags_o,
  output logic         supported_o
);

  localparam xlen_t CANONICAL_NAN_S = 64'hFFFF_FFFF_7FC0_0000;
  localparam xlen_t CANONICAL_NAN_D = 64'h7FF8_0000_0000_0000;
  localparam int unsigned FLAG_NV = 4;

  // ==========================================================================
  // OPERAND UNPACKING
  // ==========================================================================
  // A single-precision value that is not NaN-boxed reads as the canonical NaN
  typedef struct packed {
    logic        sign;
    logic [62:0] magnitude;     // exponent and mantissa, right-aligned
    logic        is_zero;
    logic        is_subnormal;
    logic        is_inf;
    logic        is_nan;
    logic        is_snan;
  } fp_fields_t;

  function automatic fp_fields_t unpack(xlen_t value, logic double);
    fp_fields_t        f;
    logic       [31:0] single;
    logic              exp_ones;
    logic              exp_zero;
    logic              mant_zero;
    logic              quiet;
    single = (value[63:32] == '1) ? value[31:0] : CANONICAL_NAN_S[31:0];
    if (double) begin
      f.sign      = value[63];
      f.magnitude = value[62:0];
      exp_ones    = (value[62:52] == '1);
      exp_zero    = (value[62:52] == '0);
      mant_zero   = (value[51:0] == '0);
      quiet       = value[51];
    end else begin
      f.sign      = single[31];
      f.magnitude = {32'b0, single[30:0]};
      exp_ones    = (single[30:23] == '1);
      exp_zero    = (single[30:23] == '0);
      mant_zero   = (single[22:0] == '0);
      quiet       = single[22];
    end
    f.is_zero      = exp_zero && mant_zero;
    f.is_subnormal = exp_zero && !mant_zero;
    f.is_inf       = exp_ones && mant_zero;
    f.is_nan       = exp_ones && !mant_zero;
    f.is_snan      = f.is_nan && !quiet;
    return f;
  endfunction

  function automatic xlen_t pack(logic sign, logic [62:0] magnitude, logic double);
    return double ? {sign, magnitude} : {32'hFFFF_FFFF, sign, magnitude[30:0]};
  endfunction

  fp_fields_t a;
  // verilator lint_off UNUSEDSIGNAL
  // Only the first operand is classified
  fp_fields_t b;
  // verilator lint_on UNUSEDSIGNAL

  assign a = unpack(src_a_i, double_i[0]);
  assign b = unpack(src_b_i, double_i[1]);

  // ==========================================================================
  // COMPARE
  // ==========================================================================
  logic any_nan;
  logic any_snan;
  logic equal;
  logic less;

  assign any_nan  = a.is_nan || b.is_nan;
  assign any_snan = a.is_snan || b.is_snan;
  assign equal    = (a.is_zero && b.is_zero) || ({a.sign, a.magnitude} == {b.sign, b.magnitude});

  always_comb begin
    if (a.is_zero && b.is_zero) begin
      less = 1'b0;
    end else if (a.sign != b.sign) begin
      less = a.sign;
    end else if (a.sign) begin
      less = (a.magnitude > b.magnitude);
    end else begin
      less = (a.magnitude < b.magnitude);
    end
  end

  // ==========================================================================
  // CLASSIFY
  // ==========================================================================
  logic [9:0] class_mask;

  always_comb begin
    class_mask    = '0;
    class_mask[0] = a.sign && a.is_inf;
    class_mask[1] = a.sign && !a.is_inf && !a.is_nan && !a.is_zero && !a.is_subnormal;
    class_mask[2] = a.sign && a.is_subnormal;
    class_mask[3] = a.sign && a.is_zero;
    class_mask[4] = !a.sign && a.is_zero;
    class_mask[5] = !a.sign && a.is_subnormal;
    class_mask[6] = !a.sign && !a.is_inf && !a.is_nan && !a.is_zero && !a.is_subnormal;
    class_mask[7] = !a.sign && a.is_inf;
    class_mask[8] = a.is_snan;
    class_mask[9] = a.is_nan && !a.is_snan;
    if (a.is_nan) begin
      class_mask[7:0] = '0;
    end
  end

  // ==========================================================================
  // RESULT
  // ==========================================================================
  logic pick_a;

  always_comb begin
    result_o    = '0;
    fflags_o    = '0;
    supported_o = 1'b1;
    pick_a      = 1'b0;
    unique case (op_i)
      FP_FSGNJ:   result_o = pack(b.sign, a.magnitude, double_i[2]);
      FP_FSGNJN:  result_o = pack(!b.sign, a.magnitude, double_i[2]);
      FP_FSGNJX:  result_o = pack(a.sign ^ b.sign, a.magnitude, double_i[2]);
      FP_FMIN, FP_FMAX: begin
        // -0 orders below +0 here, unlike the compare instructions
        if (a.sign != b.sign) begin
          pick_a = (op_i == FP_FMIN) ? a.sign : b.sign;
        end else begin
          pick_a = (op_i == FP_FMIN) ? (a.sign ? (a.magnitude >= b.magnitude) : (a.magnitude <= b.magnitude))
                                     : (a.sign ? (a.magnitude <= b.magnitude) : (a.magnitude >= b.magnitude));
        end
        if (a.is_nan && b.is_nan) begin
          result_o = double_i[2] ? CANONICAL_NAN_D : CANONICAL_NAN_S;
        end else if (a.is_nan) begin
          result_o = pack(b.sign, b.magnitude, double_i[2]);
        end else if (b.is_nan || pick_a) begin
          result_o = pack(a.sign, a.magnitude, double_i[2]);
        end else begin
          result_o = pack(b.sign, b.magnitude, double_i[2]);
        end
        fflags_o[FLAG_NV] = any_snan;
      end
      FP_FEQ: begin
        result_o          = xlen_t'(!any_nan && equal);
        fflags_o[FLAG_NV] = any_snan;
      end
      FP_FLT: begin
        result_o          = xlen_t'(!any_nan && less);
        fflags_o[FLAG_NV] = any_nan;
      end
      FP_FLE: begin
        result_o          = xlen_t'(!any_nan && (less || equal));
        fflags_o[FLAG_NV] = any_nan;
      end
      FP_FCLASS:  result_o = xlen_t'(class_mask);
      FP_FMV_X_F: result_o = double_i[2] ? src_a_i : {{32{src_a_i[31]}}, src_a_i[31:0]};
      FP_FMV_F_X: result_o = double_i[2] ? int_operand_i : {32'hFFFF_FFFF, int_operand_i[31:0]};
      default:    supported_o = 1'b0;
    endcase
  end

endmodule

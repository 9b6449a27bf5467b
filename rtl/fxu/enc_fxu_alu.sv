// Integer ALU and branch resolution of one FX pipe, combinational in EX.
module enc_fxu_alu
  import enc_pkg::*;
(
  // verilator lint_off UNUSEDSIGNAL
  // Only the ALU and branch fields of the micro-op are read here
  input  uop_t     uop_i,
  // verilator lint_on UNUSEDSIGNAL
  input  vaddr_t   pc_imm_i,           // op PC plus immediate
  input  vaddr_t   link_i,             // op PC plus its length
  input  xlen_t    src_a_i,
  input  xlen_t    src_b_i,
  input  logic     pred_taken_i,
  input  vaddr_t   pred_target_i,
  output xlen_t    result_o,
  output logic     taken_o,
  output vaddr_t   target_o,
  output vaddr_t   next_pc_o,
  output logic     mispredict_o,
  output br_kind_e kind_o
);

  // ==========================================================================
  // OPERANDS
  // ==========================================================================
  xlen_t        imm;
  xlen_t        operand_b;
  logic  [31:0] word_a;
  logic  [ 4:0] word_shamt;
  logic  [ 5:0] shamt;
  xlen_t        sum;
  xlen_t        difference;
  logic  [31:0] word_sum;
  logic  [31:0] word_difference;

  assign imm             = {{(XLEN - 32) {uop_i.imm[31]}}, uop_i.imm};
  // The register read puts the immediate on source 2 when source 2 is not valid
  assign operand_b       = src_b_i;
  assign word_a          = src_a_i[31:0];
  assign shamt           = operand_b[5:0];
  assign word_shamt      = operand_b[4:0];

  // Both sums are prefix sums, because synthesis builds a plain add as a
  // carry chain that does not fit behind the bypass mux
  assign sum             = prefix_sum(src_a_i, operand_b, 1'b0);
  assign difference      = prefix_sum(src_a_i, ~operand_b, 1'b1);
  assign word_sum        = sum[31:0];
  assign word_difference = difference[31:0];

  // Set-less-than from the difference: with equal signs the difference
  // cannot overflow and its sign is the answer
  logic less_signed;
  logic less_unsigned;

  assign less_signed   = (src_a_i[XLEN-1] != operand_b[XLEN-1]) ? src_a_i[XLEN-1]
                                                                : difference[XLEN-1];
  assign less_unsigned = (src_a_i[XLEN-1] != operand_b[XLEN-1]) ? operand_b[XLEN-1]
                                                                : difference[XLEN-1];

  // ==========================================================================
  // ALU
  // ==========================================================================
  xlen_t        alu_result;
  logic  [31:0] word_shift;

  always_comb begin
    alu_result = sum;
    word_shift = '0;
    unique case (alu_op_e'(uop_i.op))
      ALU_ADD:   alu_result = sum;
      ALU_SUB:   alu_result = difference;
      ALU_SLL:   alu_result = src_a_i << shamt;
      ALU_SLT:   alu_result = {63'b0, less_signed};
      ALU_SLTU:  alu_result = {63'b0, less_unsigned};
      ALU_XOR:   alu_result = src_a_i ^ operand_b;
      ALU_SRL:   alu_result = src_a_i >> shamt;
      ALU_SRA:   alu_result = $unsigned($signed(src_a_i) >>> shamt);
      ALU_OR:    alu_result = src_a_i | operand_b;
      ALU_AND:   alu_result = src_a_i & operand_b;
      ALU_LUI:   alu_result = imm;
      ALU_AUIPC: alu_result = pc_imm_i;
      ALU_ADDW:  alu_result = {{32{word_sum[31]}}, word_sum};
      ALU_SUBW:  alu_result = {{32{word_difference[31]}}, word_difference};
      ALU_SLLW: begin
        word_shift = word_a << word_shamt;
        alu_result = {{32{word_shift[31]}}, word_shift};
      end
      ALU_SRLW: begin
        word_shift = word_a >> word_shamt;
        alu_result = {{32{word_shift[31]}}, word_shift};
      end
      ALU_SRAW: begin
        word_shift = $unsigned($signed(word_a) >>> word_shamt);
        alu_result = {{32{word_shift[31]}}, word_shift};
      end
      default:   alu_result = sum;
    endcase
  end

  // ==========================================================================
  // BRANCH
  // ==========================================================================
  br_op_e branch_op;
  logic   condition;
  vaddr_t jump_target;
  logic   dst_link;
  logic   src_link;

  assign branch_op   = br_op_e'(uop_i.op);
  assign jump_target = {sum[XLEN-1:1], 1'b0};

  always_comb begin
    unique case (branch_op)
      BR_BEQ:  condition = (src_a_i == src_b_i);
      BR_BNE:  condition = (src_a_i != src_b_i);
      BR_BLT:  condition = ($signed(src_a_i) < $signed(src_b_i));
      BR_BGE:  condition = ($signed(src_a_i) >= $signed(src_b_i));
      BR_BLTU: condition = (src_a_i < src_b_i);
      BR_BGEU: condition = (src_a_i >= src_b_i);
      default: condition = 1'b1;
    endcase
  end

  assign taken_o   = condition;
  assign target_o  = (branch_op == BR_JALR) ? jump_target : pc_imm_i;
  assign next_pc_o = condition ? target_o : link_i;

  // JAL was checked at decode and never mispredicts here. The relative
  // target does not wait for the operands, so its compare runs beside the
  // direction compare.
  logic relative_match;

  assign relative_match = (pc_imm_i == pred_target_i);

  // JALR TARGET CHECK
  // Source 1 plus the immediate is compared with the predicted target bit
  // by bit, without the add. Each bit takes the carry it would receive if
  // every lower bit already matched, which depends only on the next lower
  // source bit, so the check is a mux and an AND tree behind the bypass.
  // Bit 0 is cleared in the target and only passes on its true carry.
  xlen_t jump_half;
  xlen_t carry_if_one;
  xlen_t carry_if_zero;
  logic  [XLEN-1:1] jump_bit_match;
  logic jump_match;

  always_comb begin
    jump_half        = imm ^ pred_target_i;
    carry_if_one     = imm | ~pred_target_i;
    carry_if_zero    = imm & ~pred_target_i;
    carry_if_one[0]  = imm[0];
    carry_if_zero[0] = 1'b0;
    for (int i = 1; i < XLEN; i++) begin
      jump_bit_match[i] = (src_a_i[i] ^ jump_half[i])
                       == (src_a_i[i-1] ? carry_if_one[i-1] : carry_if_zero[i-1]);
    end
  end

  assign jump_match = !pred_target_i[0] && (&jump_bit_match);

  always_comb begin
    unique case (branch_op)
      BR_JAL:  mispredict_o = 1'b0;
      BR_JALR: mispredict_o = !pred_taken_i || !jump_match;
      default: mispredict_o = (condition != pred_taken_i) || (condition && !relative_match);
    endcase
  end

  // Return-stack hints follow the link-register convention of the ISA
  assign dst_link = uop_i.dst_valid && !uop_i.dst.is_fp
                 && ((uop_i.dst.idx == 5'd1) || (uop_i.dst.idx == 5'd5));
  assign src_link = uop_i.src1_valid && !uop_i.src1.is_fp
                 && ((uop_i.src1.idx == 5'd1) || (uop_i.src1.idx == 5'd5));

  always_comb begin
    unique case (branch_op)
      BR_JAL:  kind_o = dst_link ? BRK_CALL : BRK_JAL;
      BR_JALR: kind_o = dst_link ? BRK_CALL : (src_link ? BRK_RET : BRK_JALR);
      default: kind_o = BRK_COND;
    endcase
  end

  // ==========================================================================
  // RESULT
  // ==========================================================================
  assign result_o = (uop_i.fu == FU_BR) ? link_i : alu_result;

endmodule

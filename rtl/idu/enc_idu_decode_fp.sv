// Decode of the F and D arithmetic, conversion and move instructions.
module enc_idu_decode_fp
  import enc_pkg::*;
  import enc_idu_pkg::*;
(
  input  logic [31:0] inst_i,
  output uop_t        uop_o,
  output logic        uses_rm_o,   // the rm field rounds
  output logic        illegal_o
);

  // ==========================================================================
  // FIELDS
  // ==========================================================================
  logic [6:0] opcode;
  logic [4:0] rd;
  logic [4:0] rs1;
  logic [4:0] rs2;
  logic [4:0] rs3;
  logic [2:0] funct3;
  logic [4:0] funct5;
  logic [1:0] fmt;
  mem_size_e  fp_size;

  assign opcode  = inst_i[6:0];
  assign rd      = inst_i[11:7];
  assign funct3  = inst_i[14:12];
  assign rs1     = inst_i[19:15];
  assign rs2     = inst_i[24:20];
  assign fmt     = inst_i[26:25];
  assign funct5  = inst_i[31:27];
  assign rs3     = inst_i[31:27];
  assign fp_size = fmt[0] ? SIZE_D : SIZE_W;

  // ==========================================================================
  // DECODE
  // ==========================================================================
  uop_t op;

  always_comb begin
    op        = '0;
    uses_rm_o = 1'b0;
    illegal_o = 1'b0;
    unique case (opcode)
      OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD: begin
        op.fu         = FU_FMA;
        op.size       = fp_size;
        op.rm         = funct3;
        op.src1_valid = 1'b1;
        op.src1       = freg(rs1);
        op.src2_valid = 1'b1;
        op.src2       = freg(rs2);
        op.src3_valid = 1'b1;
        op.src3       = freg(rs3);
        op.dst        = freg(rd);
        uses_rm_o     = 1'b1;
        illegal_o     = fmt[1];
        unique case (opcode)
          OPC_MADD:  op.op = FP_FMADD;
          OPC_MSUB:  op.op = FP_FMSUB;
          OPC_NMSUB: op.op = FP_FNMSUB;
          default:   op.op = FP_FNMADD;
        endcase
      end

      OPC_OP_FP: begin
        op.fu         = FU_FMISC;
        op.size       = fp_size;
        op.rm         = funct3;
        op.src1_valid = 1'b1;
        op.src1       = freg(rs1);
        op.dst        = freg(rd);
        illegal_o     = fmt[1];
        unique case (funct5)
          5'b00000, 5'b00001, 5'b00010: begin
            op.fu         = FU_FMA;
            op.src2_valid = 1'b1;
            op.src2       = freg(rs2);
            uses_rm_o     = 1'b1;
            unique case (funct5[1:0])
              2'b00:   op.op = FP_FADD;
              2'b01:   op.op = FP_FSUB;
              default: op.op = FP_FMUL;
            endcase
          end
          5'b00011: begin
            op.fu         = FU_FDIV;
            op.op         = FP_FDIV;
            op.src2_valid = 1'b1;
            op.src2       = freg(rs2);
            uses_rm_o     = 1'b1;
          end
          5'b01011: begin
            op.fu     = FU_FDIV;
            op.op     = FP_FSQRT;
            uses_rm_o = 1'b1;
            illegal_o = fmt[1] || (rs2 != 5'd0);
          end
          5'b00100: begin
            op.src2_valid = 1'b1;
            op.src2       = freg(rs2);
            unique case (funct3)
              3'b000:  op.op = FP_FSGNJ;
              3'b001:  op.op = FP_FSGNJN;
              3'b010:  op.op = FP_FSGNJX;
              default: illegal_o = 1'b1;
            endcase
          end
          5'b00101: begin
            op.src2_valid = 1'b1;
            op.src2       = freg(rs2);
            unique case (funct3)
              3'b000:  op.op = FP_FMIN;
              3'b001:  op.op = FP_FMAX;
              default: illegal_o = 1'b1;
            endcase
          end
          5'b01000: begin
            op.op     = FP_FCVT_F_F;
            uses_rm_o = 1'b1;
            illegal_o = fmt[1] || (rs2 != {4'b0000, ~fmt[0]});
          end
          5'b10100: begin
            op.src2_valid = 1'b1;
            op.src2       = freg(rs2);
            op.dst        = xreg(rd);
            unique case (funct3)
              3'b010:  op.op = FP_FEQ;
              3'b001:  op.op = FP_FLT;
              3'b000:  op.op = FP_FLE;
              default: illegal_o = 1'b1;
            endcase
          end
          5'b11000: begin
            op.dst    = xreg(rd);
            uses_rm_o = 1'b1;
            unique case (rs2)
              5'd0:    op.op = FP_FCVT_W_F;
              5'd1:    op.op = FP_FCVT_WU_F;
              5'd2:    op.op = FP_FCVT_L_F;
              5'd3:    op.op = FP_FCVT_LU_F;
              default: illegal_o = 1'b1;
            endcase
          end
          5'b11010: begin
            op.src1   = xreg(rs1);
            uses_rm_o = 1'b1;
            unique case (rs2)
              5'd0:    op.op = FP_FCVT_F_W;
              5'd1:    op.op = FP_FCVT_F_WU;
              5'd2:    op.op = FP_FCVT_F_L;
              5'd3:    op.op = FP_FCVT_F_LU;
              default: illegal_o = 1'b1;
            endcase
          end
          5'b11100: begin
            op.dst    = xreg(rd);
            illegal_o = fmt[1] || (rs2 != 5'd0) || (funct3[2:1] != 2'b00);
            op.op     = funct3[0] ? FP_FCLASS : FP_FMV_X_F;
          end
          5'b11110: begin
            op.op     = FP_FMV_F_X;
            op.src1   = xreg(rs1);
            illegal_o = fmt[1] || (rs2 != 5'd0) || (funct3 != 3'b000);
          end
          default: illegal_o = 1'b1;
        endcase
      end

      default: illegal_o = 1'b1;
    endcase
  end

  assign uop_o = op;

endmodule

// Expansion of a 16-bit RV64C instruction into its 32-bit form.
module enc_idu_expand
  import enc_idu_pkg::*;
(
  input  logic [15:0] parcel_i,
  output logic [31:0] inst_o,
  output logic        illegal_o
);

  // ==========================================================================
  // FIELDS
  // ==========================================================================
  logic [15:0] p;
  logic [2:0]  funct3;
  logic [4:0]  rd;
  logic [4:0]  rs2;
  logic [4:0]  rd_short;
  logic [4:0]  rs1_short;
  logic [4:0]  rs2_short;

  assign p         = parcel_i;
  assign funct3    = p[15:13];
  assign rd        = p[11:7];
  assign rs2       = p[6:2];
  assign rd_short  = {2'b01, p[4:2]};
  assign rs1_short = {2'b01, p[9:7]};
  assign rs2_short = {2'b01, p[4:2]};

  // Immediates
  logic [11:0] imm_addi4spn;
  logic [11:0] imm_word;
  logic [11:0] imm_double;
  logic [11:0] imm_six;
  logic [11:0] imm_addi16sp;
  logic [19:0] imm_lui;
  /* verilator lint_off UNUSEDSIGNAL */ // offset bit 0 is never encoded
  logic [20:0] imm_jump;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [12:0] imm_branch;
  logic [11:0] imm_lwsp;
  logic [11:0] imm_ldsp;
  logic [11:0] imm_swsp;
  logic [11:0] imm_sdsp;
  logic [5:0]  shamt;

  assign imm_addi4spn = {2'b00, p[10:7], p[12:11], p[5], p[6], 2'b00};
  assign imm_word     = {5'b0, p[5], p[12:10], p[6], 2'b00};
  assign imm_double   = {4'b0, p[6:5], p[12:10], 3'b000};
  assign imm_six      = {{7{p[12]}}, p[6:2]};
  assign imm_addi16sp = {{3{p[12]}}, p[4:3], p[5], p[2], p[6], 4'b0000};
  assign imm_lui      = {{15{p[12]}}, p[6:2]};
  assign imm_jump     = {{10{p[12]}}, p[8], p[10:9], p[6], p[7], p[2], p[11], p[5:3], 1'b0};
  assign imm_branch   = {{5{p[12]}}, p[6:5], p[2], p[11:10], p[4:3], 1'b0};
  assign imm_lwsp     = {4'b0, p[3:2], p[12], p[6:4], 2'b00};
  assign imm_ldsp     = {3'b0, p[4:2], p[12], p[6:5], 3'b000};
  assign imm_swsp     = {4'b0, p[8:7], p[12:9], 2'b00};
  assign imm_sdsp     = {3'b0, p[9:7], p[12:10], 3'b000};
  assign shamt        = {p[12], p[6:2]};

  // ==========================================================================
  // ENCODERS
  // ==========================================================================
  function automatic logic [31:0] enc_i(logic [11:0] imm, logic [4:0] rs1, logic [2:0] f3,
                                        logic [4:0] rdest, logic [6:0] opcode);
    return {imm, rs1, f3, rdest, opcode};
  endfunction

  function automatic logic [31:0] enc_s(logic [11:0] imm, logic [4:0] src2, logic [4:0] rs1,
                                        logic [2:0] f3, logic [6:0] opcode);
    return {imm[11:5], src2, rs1, f3, imm[4:0], opcode};
  endfunction

  function automatic logic [31:0] enc_r(logic [6:0] f7, logic [4:0] src2, logic [4:0] rs1,
                                        logic [2:0] f3, logic [4:0] rdest, logic [6:0] opcode);
    return {f7, src2, rs1, f3, rdest, opcode};
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // offset bit 0 is never encoded
  function automatic logic [31:0] enc_b(logic [12:0] imm, logic [4:0] rs1, logic [2:0] f3);
    return {imm[12], imm[10:5], 5'd0, rs1, f3, imm[4:1], imm[11], OPC_BRANCH};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // EXPANSION
  // ==========================================================================
  always_comb begin
    inst_o    = '0;
    illegal_o = 1'b0;
    unique case (p[1:0])
      // Quadrant 0
      2'b00: begin
        unique case (funct3)
          3'b000: begin
            inst_o    = enc_i(imm_addi4spn, 5'd2, 3'b000, rd_short, OPC_OP_IMM);
            illegal_o = (imm_addi4spn == '0);
          end
          3'b001: inst_o = enc_i(imm_double, rs1_short, 3'b011, rd_short, OPC_LOAD_FP);
          3'b010: inst_o = enc_i(imm_word, rs1_short, 3'b010, rd_short, OPC_LOAD);
          3'b011: inst_o = enc_i(imm_double, rs1_short, 3'b011, rd_short, OPC_LOAD);
          3'b101: inst_o = enc_s(imm_double, rs2_short, rs1_short, 3'b011, OPC_STORE_FP);
          3'b110: inst_o = enc_s(imm_word, rs2_short, rs1_short, 3'b010, OPC_STORE);
          3'b111: inst_o = enc_s(imm_double, rs2_short, rs1_short, 3'b011, OPC_STORE);
          default: illegal_o = 1'b1;
        endcase
      end

      // Quadrant 1
      2'b01: begin
        unique case (funct3)
          3'b000: inst_o = enc_i(imm_six, rd, 3'b000, rd, OPC_OP_IMM);
          3'b001: begin
            inst_o    = enc_i(imm_six, rd, 3'b000, rd, OPC_OP_IMM_32);
            illegal_o = (rd == 5'd0);
          end
          3'b010: inst_o = enc_i(imm_six, 5'd0, 3'b000, rd, OPC_OP_IMM);
          3'b011: begin
            if (rd == 5'd2) begin
              inst_o    = enc_i(imm_addi16sp, 5'd2, 3'b000, 5'd2, OPC_OP_IMM);
              illegal_o = (imm_addi16sp == '0);
            end else begin
              inst_o    = {imm_lui, rd, OPC_LUI};
              illegal_o = (shamt == '0);
            end
          end
          3'b100: begin
            unique case (p[11:10])
              2'b00: inst_o = enc_i({6'b000000, shamt}, rs1_short, 3'b101, rs1_short, OPC_OP_IMM);
              2'b01: inst_o = enc_i({6'b010000, shamt}, rs1_short, 3'b101, rs1_short, OPC_OP_IMM);
              2'b10: inst_o = enc_i(imm_six, rs1_short, 3'b111, rs1_short, OPC_OP_IMM);
              default: begin
                unique case ({p[12], p[6:5]})
                  3'b000: inst_o = enc_r(7'b0100000, rs2_short, rs1_short, 3'b000, rs1_short, OPC_OP);
                  3'b001: inst_o = enc_r(7'b0000000, rs2_short, rs1_short, 3'b100, rs1_short, OPC_OP);
                  3'b010: inst_o = enc_r(7'b0000000, rs2_short, rs1_short, 3'b110, rs1_short, OPC_OP);
                  3'b011: inst_o = enc_r(7'b0000000, rs2_short, rs1_short, 3'b111, rs1_short, OPC_OP);
                  3'b100: inst_o = enc_r(7'b0100000, rs2_short, rs1_short, 3'b000, rs1_short, OPC_OP_32);
                  3'b101: inst_o = enc_r(7'b0000000, rs2_short, rs1_short, 3'b000, rs1_short, OPC_OP_32);
                  default: illegal_o = 1'b1;
                endcase
              end
            endcase
          end
          3'b101: inst_o = {imm_jump[20], imm_jump[10:1], imm_jump[11], imm_jump[19:12], 5'd0, OPC_JAL};
          3'b110: inst_o = enc_b(imm_branch, rs1_short, 3'b000);
          default: inst_o = enc_b(imm_branch, rs1_short, 3'b001);
        endcase
      end

      // Quadrant 2
      2'b10: begin
        unique case (funct3)
          3'b000: inst_o = enc_i({6'b000000, shamt}, rd, 3'b001, rd, OPC_OP_IMM);
          3'b001: inst_o = enc_i(imm_ldsp, 5'd2, 3'b011, rd, OPC_LOAD_FP);
          3'b010: begin
            inst_o    = enc_i(imm_lwsp, 5'd2, 3'b010, rd, OPC_LOAD);
            illegal_o = (rd == 5'd0);
          end
          3'b011: begin
            inst_o    = enc_i(imm_ldsp, 5'd2, 3'b011, rd, OPC_LOAD);
            illegal_o = (rd == 5'd0);
          end
          3'b100: begin
            if (!p[12]) begin
              if (rs2 == 5'd0) begin
                inst_o    = enc_i(12'd0, rd, 3'b000, 5'd0, OPC_JALR);
                illegal_o = (rd == 5'd0);
              end else begin
                inst_o = enc_r(7'b0000000, rs2, 5'd0, 3'b000, rd, OPC_OP);
              end
            end else begin
              if (rs2 == 5'd0 && rd == 5'd0) begin
                inst_o = 32'h0010_0073;
              end else if (rs2 == 5'd0) begin
                inst_o = enc_i(12'd0, rd, 3'b000, 5'd1, OPC_JALR);
              end else begin
                inst_o = enc_r(7'b0000000, rs2, rd, 3'b000, rd, OPC_OP);
              end
            end
          end
          3'b101: inst_o = enc_s(imm_sdsp, rs2, 5'd2, 3'b011, OPC_STORE_FP);
          3'b110: inst_o = enc_s(imm_swsp, rs2, 5'd2, 3'b010, OPC_STORE);
          default: inst_o = enc_s(imm_sdsp, rs2, 5'd2, 3'b011, OPC_STORE);
        endcase
      end

      // A 32-bit instruction never reaches the expander
      default: illegal_o = 1'b1;
    endcase
  end

endmodule

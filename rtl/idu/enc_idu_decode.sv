// Decode and cracking of one RV64GC instruction into at most two micro-ops.
module enc_idu_decode
  import enc_pkg::*;
  import enc_idu_pkg::*;
(
  // The prediction kind and the refetch fields are handled at D2, and only
  // the privilege, FS, frm and trap-control CSR fields matter here.
  /* verilator lint_off UNUSEDSIGNAL */
  input  fetch_inst_t   inst_i,
  input  csr_state_t    csr_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output decoded_inst_t decoded_o
);

  // ==========================================================================
  // FIELDS
  // ==========================================================================
  logic [31:0] ins;
  logic [6:0]  opcode;
  logic [4:0]  rd;
  logic [4:0]  rs1;
  logic [4:0]  rs2;
  logic [2:0]  funct3;
  logic [6:0]  funct7;
  logic [4:0]  funct5;
  logic [31:0] imm_i;
  logic [31:0] imm_s;
  logic [31:0] imm_b;
  logic [31:0] imm_u;
  logic [31:0] imm_j;

  assign ins    = inst_i.inst;
  assign opcode = ins[6:0];
  assign rd     = ins[11:7];
  assign funct3 = ins[14:12];
  assign rs1    = ins[19:15];
  assign rs2    = ins[24:20];
  assign funct7 = ins[31:25];
  assign funct5 = ins[31:27];
  assign imm_i  = {{20{ins[31]}}, ins[31:20]};
  assign imm_s  = {{20{ins[31]}}, ins[31:25], ins[11:7]};
  assign imm_b  = {{19{ins[31]}}, ins[31], ins[7], ins[30:25], ins[11:8], 1'b0};
  assign imm_u  = {ins[31:12], 12'b0};
  assign imm_j  = {{11{ins[31]}}, ins[31], ins[19:12], ins[20], ins[30:21], 1'b0};

  function automatic logic link_reg(logic [4:0] index);
    return (index == 5'd1) || (index == 5'd5);
  endfunction

  // ==========================================================================
  // DECODE
  // ==========================================================================
  // FP arithmetic, conversions and moves. Only the operation, size,
  // rounding and register fields are taken from it.
  /* verilator lint_off UNUSEDSIGNAL */
  uop_t fp_op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic fp_uses_rm;
  logic fp_illegal;

  enc_idu_decode_fp u_decode_fp (
    .inst_i    (ins),
    .uop_o     (fp_op),
    .uses_rm_o (fp_uses_rm),
    .illegal_o (fp_illegal)
  );

  uop_t        op_main;
  uop_t        op_data;
  logic        dst_enable;
  logic        illegal;
  logic        virt_instr;
  logic        fp_inst;
  logic        uses_rm;
  logic        cracked;
  logic        serial;
  logic        atomic;
  logic        branch;
  br_kind_e    kind;

  always_comb begin
    op_main       = '0;
    op_data       = '0;
    dst_enable    = 1'b0;
    illegal       = 1'b0;
    virt_instr    = 1'b0;
    fp_inst       = 1'b0;
    uses_rm       = 1'b0;
    cracked       = 1'b0;
    serial        = 1'b0;
    atomic        = 1'b0;
    branch        = 1'b0;
    kind          = BRK_NONE;
    op_main.valid = 1'b1;
    op_main.first = 1'b1;
    op_main.rvc   = inst_i.rvc;

    unique case (opcode)
      OPC_LUI: begin
        op_main.fu  = FU_ALU;
        op_main.op  = ALU_LUI;
        op_main.imm = imm_u;
        op_main.dst = xreg(rd);
        dst_enable  = 1'b1;
      end

      OPC_AUIPC: begin
        op_main.fu  = FU_ALU;
        op_main.op  = ALU_AUIPC;
        op_main.imm = imm_u;
        op_main.dst = xreg(rd);
        dst_enable  = 1'b1;
      end

      OPC_JAL: begin
        op_main.fu  = FU_BR;
        op_main.op  = BR_JAL;
        op_main.imm = imm_j;
        op_main.dst = xreg(rd);
        dst_enable  = 1'b1;
        kind        = link_reg(rd) ? BRK_CALL : BRK_JAL;
      end

      OPC_JALR: begin
        op_main.fu         = FU_BR;
        op_main.op         = BR_JALR;
        op_main.imm        = imm_i;
        op_main.src1_valid = 1'b1;
        op_main.src1       = xreg(rs1);
        op_main.dst        = xreg(rd);
        dst_enable         = 1'b1;
        branch             = 1'b1;
        illegal            = (funct3 != 3'b000);
        if (link_reg(rd)) begin
          kind = BRK_CALL;
        end else if (rd == 5'd0 && link_reg(rs1)) begin
          kind = BRK_RET;
        end else begin
          kind = BRK_JALR;
        end
      end

      OPC_BRANCH: begin
        op_main.fu         = FU_BR;
        op_main.imm        = imm_b;
        op_main.src1_valid = 1'b1;
        op_main.src1       = xreg(rs1);
        op_main.src2_valid = 1'b1;
        op_main.src2       = xreg(rs2);
        branch             = 1'b1;
        kind               = BRK_COND;
        unique case (funct3)
          3'b000:  op_main.op = BR_BEQ;
          3'b001:  op_main.op = BR_BNE;
          3'b100:  op_main.op = BR_BLT;
          3'b101:  op_main.op = BR_BGE;
          3'b110:  op_main.op = BR_BLTU;
          3'b111:  op_main.op = BR_BGEU;
          default: illegal = 1'b1;
        endcase
      end

      OPC_LOAD: begin
        op_main.fu         = FU_LD;
        op_main.op         = MEM_LOAD;
        op_main.size       = mem_size_e'(funct3[1:0]);
        op_main.sign       = ~funct3[2];
        op_main.imm        = imm_i;
        op_main.src1_valid = 1'b1;
        op_main.src1       = xreg(rs1);
        op_main.dst        = xreg(rd);
        dst_enable         = 1'b1;
        illegal            = (funct3 == 3'b111);
      end

      OPC_STORE: begin
        op_main.fu         = FU_STA;
        op_main.op         = MEM_STORE;
        op_main.size       = mem_size_e'(funct3[1:0]);
        op_main.imm        = imm_s;
        op_main.src1_valid = 1'b1;
        op_main.src1       = xreg(rs1);
        op_data.fu         = FU_STD;
        op_data.op         = MEM_STORE;
        op_data.src2_valid = 1'b1;
        op_data.src2       = xreg(rs2);
        cracked            = 1'b1;
        illegal            = funct3[2];
      end

      OPC_LOAD_FP: begin
        op_main.fu         = FU_LD;
        op_main.op         = MEM_LOAD;
        op_main.size       = mem_size_e'(funct3[1:0]);
        op_main.imm        = imm_i;
        op_main.src1_valid = 1'b1;
        op_main.src1       = xreg(rs1);
        op_main.dst        = freg(rd);
        dst_enable         = 1'b1;
        fp_inst            = 1'b1;
        illegal            = (funct3 != 3'b010) && (funct3 != 3'b011);
      end

      OPC_STORE_FP: begin
        op_main.fu         = FU_STA;
        op_main.op         = MEM_STORE;
        op_main.size       = mem_size_e'(funct3[1:0]);
        op_main.imm        = imm_s;
        op_main.src1_valid = 1'b1;
        op_main.src1       = xreg(rs1);
        op_data.fu         = FU_STD;
        op_data.op         = MEM_STORE;
        op_data.src2_valid = 1'b1;
        op_data.src2       = freg(rs2);
        cracked            = 1'b1;
        fp_inst            = 1'b1;
        illegal            = (funct3 != 3'b010) && (funct3 != 3'b011);
      end

      OPC_OP_IMM: begin
        op_main.fu         = FU_ALU;
        op_main.imm        = imm_i;
        op_main.src1_valid = 1'b1;
        op_main.src1       = xreg(rs1);
        op_main.dst        = xreg(rd);
        dst_enable         = 1'b1;
        unique case (funct3)
          3'b000: op_main.op = ALU_ADD;
          3'b010: op_main.op = ALU_SLT;
          3'b011: op_main.op = ALU_SLTU;
          3'b100: op_main.op = ALU_XOR;
          3'b110: op_main.op = ALU_OR;
          3'b111: op_main.op = ALU_AND;
          3'b001: begin
            op_main.op  = ALU_SLL;
            op_main.imm = {26'b0, ins[25:20]};
            illegal     = (ins[31:26] != 6'b000000);
          end
          default: begin
            op_main.op  = ins[30] ? ALU_SRA : ALU_SRL;
            op_main.imm = {26'b0, ins[25:20]};
            illegal     = (ins[31] || ins[29:26] != 4'b0000);
          end
        endcase
      end

      OPC_OP_IMM_32: begin
        op_main.fu         = FU_ALU;
        op_main.imm        = imm_i;
        op_main.src1_valid = 1'b1;
        op_main.src1       = xreg(rs1);
        op_main.dst        = xreg(rd);
        dst_enable         = 1'b1;
        unique case (funct3)
          3'b000: op_main.op = ALU_ADDW;
          3'b001: begin
            op_main.op  = ALU_SLLW;
            op_main.imm = {27'b0, ins[24:20]};
            illegal     = (funct7 != 7'b0000000);
          end
          3'b101: begin
            op_main.op  = ins[30] ? ALU_SRAW : ALU_SRLW;
            op_main.imm = {27'b0, ins[24:20]};
            illegal     = (funct7 != 7'b0000000) && (funct7 != 7'b0100000);
          end
          default: illegal = 1'b1;
        endcase
      end

      OPC_OP: begin
        op_main.fu         = FU_ALU;
        op_main.src1_valid = 1'b1;
        op_main.src1       = xreg(rs1);
        op_main.src2_valid = 1'b1;
        op_main.src2       = xreg(rs2);
        op_main.dst        = xreg(rd);
        dst_enable         = 1'b1;
        unique case (funct7)
          7'b0000000: begin
            unique case (funct3)
              3'b000: op_main.op = ALU_ADD;
              3'b001: op_main.op = ALU_SLL;
              3'b010: op_main.op = ALU_SLT;
              3'b011: op_main.op = ALU_SLTU;
              3'b100: op_main.op = ALU_XOR;
              3'b101: op_main.op = ALU_SRL;
              3'b110: op_main.op = ALU_OR;
              default: op_main.op = ALU_AND;
            endcase
          end
          7'b0100000: begin
            unique case (funct3)
              3'b000:  op_main.op = ALU_SUB;
              3'b101:  op_main.op = ALU_SRA;
              default: illegal = 1'b1;
            endcase
          end
          7'b0000001: begin
            unique case (funct3)
              3'b000: begin
                op_main.fu = FU_MUL;
                op_main.op = MUL_MUL;
              end
              3'b001: begin
                op_main.fu = FU_MUL;
                op_main.op = MUL_MULH;
              end
              3'b010: begin
                op_main.fu = FU_MUL;
                op_main.op = MUL_MULHSU;
              end
              3'b011: begin
                op_main.fu = FU_MUL;
                op_main.op = MUL_MULHU;
              end
              3'b100: begin
                op_main.fu = FU_DIV;
                op_main.op = DIV_DIV;
              end
              3'b101: begin
                op_main.fu = FU_DIV;
                op_main.op = DIV_DIVU;
              end
              3'b110: begin
                op_main.fu = FU_DIV;
                op_main.op = DIV_REM;
              end
              default: begin
                op_main.fu = FU_DIV;
                op_main.op = DIV_REMU;
              end
            endcase
          end
          default: illegal = 1'b1;
        endcase
      end

      OPC_OP_32: begin
        op_main.fu         = FU_ALU;
        op_main.src1_valid = 1'b1;
        op_main.src1       = xreg(rs1);
        op_main.src2_valid = 1'b1;
        op_main.src2       = xreg(rs2);
        op_main.dst        = xreg(rd);
        dst_enable         = 1'b1;
        unique case ({
          funct7, funct3
        })
          {7'b0000000, 3'b000}: op_main.op = ALU_ADDW;
          {7'b0100000, 3'b000}: op_main.op = ALU_SUBW;
          {7'b0000000, 3'b001}: op_main.op = ALU_SLLW;
          {7'b0000000, 3'b101}: op_main.op = ALU_SRLW;
          {7'b0100000, 3'b101}: op_main.op = ALU_SRAW;
          {7'b0000001, 3'b000}: begin
            op_main.fu = FU_MUL;
            op_main.op = MUL_MULW;
          end
          {7'b0000001, 3'b100}: begin
            op_main.fu = FU_DIV;
            op_main.op = DIV_DIVW;
          end
          {7'b0000001, 3'b101}: begin
            op_main.fu = FU_DIV;
            op_main.op = DIV_DIVUW;
          end
          {7'b0000001, 3'b110}: begin
            op_main.fu = FU_DIV;
            op_main.op = DIV_REMW;
          end
          {7'b0000001, 3'b111}: begin
            op_main.fu = FU_DIV;
            op_main.op = DIV_REMUW;
          end
          default: illegal = 1'b1;
        endcase
      end

      OPC_MISC_MEM: begin
        op_main.fu      = FU_SYS;
        op_main.imm     = imm_i;
        op_main.at_head = 1'b1;
        serial          = 1'b1;
        unique case (funct3)
          3'b000:  op_main.op = SYS_FENCE;
          3'b001:  op_main.op = SYS_FENCE_I;
          default: illegal = 1'b1;
        endcase
      end

      OPC_AMO: begin
        op_main.fu         = FU_STA;
        op_main.size       = mem_size_e'(funct3[1:0]);
        op_main.src1_valid = 1'b1;
        op_main.src1       = xreg(rs1);
        op_main.dst        = xreg(rd);
        op_main.at_head    = 1'b1;
        op_data.fu         = FU_STD;
        op_data.src2_valid = 1'b1;
        op_data.src2       = xreg(rs2);
        op_data.at_head    = 1'b1;
        dst_enable         = 1'b1;
        cracked            = 1'b1;
        atomic             = 1'b1;
        illegal            = (funct3 != 3'b010) && (funct3 != 3'b011);
        unique case (funct5)
          5'b00010: begin
            op_main.fu         = FU_LD;
            op_main.op         = MEM_LR;
            op_main.sign       = 1'b1;
            cracked            = 1'b0;
            illegal            = illegal || (rs2 != 5'd0);
          end
          5'b00011: op_main.op = MEM_SC;
          5'b00001: op_main.op = MEM_AMOSWAP;
          5'b00000: op_main.op = MEM_AMOADD;
          5'b00100: op_main.op = MEM_AMOXOR;
          5'b01100: op_main.op = MEM_AMOAND;
          5'b01000: op_main.op = MEM_AMOOR;
          5'b10000: op_main.op = MEM_AMOMIN;
          5'b10100: op_main.op = MEM_AMOMAX;
          5'b11000: op_main.op = MEM_AMOMINU;
          5'b11100: op_main.op = MEM_AMOMAXU;
          default:  illegal = 1'b1;
        endcase
        op_data.op = op_main.op;
      end

      OPC_SYSTEM: begin
        op_main.fu      = FU_SYS;
        op_main.at_head = 1'b1;
        serial          = 1'b1;
        if (funct3 == 3'b000) begin
          if (ins == 32'h0000_0073) begin
            op_main.op = SYS_ECALL;
          end else if (ins == 32'h0010_0073) begin
            op_main.op = SYS_EBREAK;
          end else if (ins == 32'h1020_0073) begin
            op_main.op = SYS_SRET;
            if (csr_i.virt) begin
              virt_instr = (csr_i.priv == PRIV_U) || csr_i.vtsr;
            end else begin
              illegal = (csr_i.priv == PRIV_U) || (csr_i.tsr && csr_i.priv == PRIV_S);
            end
          end else if (ins == 32'h3020_0073) begin
            op_main.op = SYS_MRET;
            illegal    = (csr_i.priv != PRIV_M);
          end else if (ins == 32'h1050_0073) begin
            op_main.op = SYS_WFI;
            if (csr_i.tw) begin
              illegal = (csr_i.priv != PRIV_M);
            end else if (csr_i.virt) begin
              virt_instr = (csr_i.priv == PRIV_U) || csr_i.vtw;
            end else begin
              illegal = (csr_i.priv == PRIV_U);
            end
          end else if (funct7 == 7'b0001001 && rd == 5'd0) begin
            op_main.op         = SYS_SFENCE_VMA;
            op_main.src1_valid = 1'b1;
            op_main.src1       = xreg(rs1);
            op_main.src2_valid = 1'b1;
            op_main.src2       = xreg(rs2);
            if (csr_i.virt) begin
              virt_instr = (csr_i.priv == PRIV_U) || csr_i.vtvm;
            end else begin
              illegal = (csr_i.priv == PRIV_U) || (csr_i.tvm && csr_i.priv == PRIV_S);
            end
          end else if ((funct7 == 7'b0010001 || funct7 == 7'b0110001) && rd == 5'd0) begin
            op_main.op         = funct7[5] ? SYS_HFENCE_GVMA : SYS_HFENCE_VVMA;
            op_main.src1_valid = 1'b1;
            op_main.src1       = xreg(rs1);
            op_main.src2_valid = 1'b1;
            op_main.src2       = xreg(rs2);
            virt_instr         = csr_i.virt;
            illegal            = !csr_i.virt && ((csr_i.priv == PRIV_U)
                                 || (funct7[5] && csr_i.tvm && csr_i.priv == PRIV_S));
          end else begin
            illegal = 1'b1;
          end
        end else if (funct3 == 3'b100) begin
          // HLV, HLVX and HSV are plain loads and stores marked in rm
          op_main.at_head    = 1'b0;
          serial             = 1'b0;
          op_main.size       = mem_size_e'(funct7[2:1]);
          op_main.rm[RM_HYP] = 1'b1;
          op_main.src1_valid = 1'b1;
          op_main.src1       = xreg(rs1);
          virt_instr         = csr_i.virt;
          illegal            = !csr_i.virt && (csr_i.priv == PRIV_U) && !csr_i.hu;
          if (funct7[6:3] != 4'b0110) begin
            illegal = 1'b1;
          end else if (funct7[0]) begin
            op_main.fu         = FU_STA;
            op_main.op         = MEM_STORE;
            op_data.fu         = FU_STD;
            op_data.op         = MEM_STORE;
            op_data.src2_valid = 1'b1;
            op_data.src2       = xreg(rs2);
            cracked            = 1'b1;
            illegal            = illegal || (rd != 5'd0);
          end else begin
            op_main.fu          = FU_LD;
            op_main.op          = MEM_LOAD;
            op_main.sign        = !rs2[0];
            op_main.rm[RM_HLVX] = rs2[1];
            op_main.dst         = xreg(rd);
            dst_enable          = 1'b1;
            // HLV.D has no unsigned or HLVX form, HLV.B no HLVX form
            unique case (rs2)
              5'b00000: ;
              5'b00001: illegal = illegal || (funct7[2:1] == 2'b11);
              5'b00011: illegal = illegal || (funct7[2:1] == 2'b00) || (funct7[2:1] == 2'b11);
              default:  illegal = 1'b1;
            endcase
          end
        end else begin
          op_main.imm = {15'b0, rs1, ins[31:20]};
          op_main.dst = xreg(rd);
          dst_enable  = 1'b1;
          if (!funct3[2]) begin
            op_main.src1_valid = 1'b1;
            op_main.src1       = xreg(rs1);
          end
          unique case (funct3)
            3'b001:  op_main.op = SYS_CSRRW;
            3'b010:  op_main.op = SYS_CSRRS;
            3'b011:  op_main.op = SYS_CSRRC;
            3'b101:  op_main.op = SYS_CSRRWI;
            3'b110:  op_main.op = SYS_CSRRSI;
            3'b111:  op_main.op = SYS_CSRRCI;
            default: illegal = 1'b1;
          endcase
          // fflags, frm and fcsr exist only while the FP state is on
          fp_inst = (ins[31:20] == CSR_FFLAGS) || (ins[31:20] == CSR_FRM)
                    || (ins[31:20] == CSR_FCSR);
        end
      end

      OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD, OPC_OP_FP: begin
        op_main.fu         = fp_op.fu;
        op_main.op         = fp_op.op;
        op_main.size       = fp_op.size;
        op_main.rm         = fp_op.rm;
        op_main.src1_valid = fp_op.src1_valid;
        op_main.src1       = fp_op.src1;
        op_main.src2_valid = fp_op.src2_valid;
        op_main.src2       = fp_op.src2;
        op_main.src3_valid = fp_op.src3_valid;
        op_main.src3       = fp_op.src3;
        op_main.dst        = fp_op.dst;
        dst_enable         = 1'b1;
        fp_inst            = 1'b1;
        uses_rm            = fp_uses_rm;
        illegal            = fp_illegal;
      end

      default: illegal = 1'b1;
    endcase

    // Reserved rounding modes, static or taken from frm. Every write of frm
    // refetches the younger instructions, so the frm seen here is the one
    // the op will round with.
    if (uses_rm && ((funct3 == 3'b101) || (funct3 == 3'b110)
                    || ((funct3 == 3'b111) && (csr_i.frm > 3'b100)))) begin
      illegal = 1'b1;
    end
    // In V=1 the FP state must be on in both mstatus and vsstatus
    if (fp_inst && (csr_i.fs == 2'b00 || (csr_i.virt && csr_i.vs_fs == 2'b00))) begin
      illegal = 1'b1;
    end
    if (inst_i.rvc && inst_i.rvc_illegal) begin
      illegal = 1'b1;
    end

    // x0 is never a destination
    op_main.dst_valid = dst_enable && !(!op_main.dst.is_fp && op_main.dst.idx == 5'd0);
    op_data.valid     = cracked;
    op_data.size      = op_main.size;
    op_data.rvc       = inst_i.rvc;
  end

  // ==========================================================================
  // EXCEPTION CARRIERS
  // ==========================================================================
  uop_t carrier;
  logic carries_exc;

  assign carries_exc = inst_i.exc.valid || illegal || virt_instr;

  always_comb begin
    carrier             = '0;
    carrier.valid       = 1'b1;
    carrier.fu          = FU_NONE;
    carrier.first       = 1'b1;
    carrier.rvc         = inst_i.rvc;
    carrier.exc.valid   = 1'b1;
    // A reserved encoding is illegal in every mode, so illegal wins over
    // a virtual-instruction exception
    carrier.exc.cause   = inst_i.exc.valid ? inst_i.exc.cause
                          : (illegal ? EXC_ILLEGAL : EXC_VIRTUAL_INSTR);
    carrier.exc_tval_hi = inst_i.exc.valid && inst_i.exc_tval_hi;
    carrier.imm         = inst_i.exc.valid ? '0 : inst_i.raw;
  end

  // ==========================================================================
  // OUTPUT
  // ==========================================================================
  always_comb begin
    decoded_o             = '0;
    decoded_o.pc          = inst_i.pc;
    decoded_o.rvc         = inst_i.rvc;
    decoded_o.meta        = inst_i.meta;
    decoded_o.pred_taken  = inst_i.pred_taken;
    decoded_o.pred_target = inst_i.pred_target;
    if (carries_exc) begin
      decoded_o.uop[0] = carrier;
      decoded_o.alone  = 1'b1;
    end else begin
      decoded_o.uop[0]  = op_main;
      decoded_o.uop[1]  = op_data;
      decoded_o.cracked = cracked;
      decoded_o.serial  = serial || atomic;
      decoded_o.alone   = serial || atomic;
      decoded_o.branch  = branch;
      decoded_o.kind    = kind;
    end
  end

endmodule

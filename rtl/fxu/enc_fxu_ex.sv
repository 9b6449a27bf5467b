// EX stage of both FX pipes: results, branch resolution, store data, system requests and long-op starts.
module enc_fxu_ex
  import enc_pkg::*;
  import enc_fxu_pkg::*;
(
  input  logic        [NUM_FX_PIPES-1:0] valid_i,
  // verilator lint_off UNUSEDSIGNAL
  // Each pipe reads only the fields its op needs
  input  issue_t      [NUM_FX_PIPES-1:0] issue_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                           flush_i,
  input  redirect_t                      redirect_i,
  // verilator lint_off UNUSEDSIGNAL
  // The LS and FP operands pass by
  input  xlen_t       [NUM_INT_RD-1:0]   operand_i,
  // verilator lint_on UNUSEDSIGNAL

  // ALU AND BRANCH OUTCOME
  input  xlen_t       [NUM_FX_PIPES-1:0] alu_result_i,
  input  logic        [NUM_FX_PIPES-1:0] branch_taken_i,
  input  vaddr_t      [NUM_FX_PIPES-1:0] branch_target_i,
  input  logic        [NUM_FX_PIPES-1:0] branch_mispredict_i,
  input  vaddr_t      [NUM_FX_PIPES-1:0] fault_pc_i,
  input  sys_resp_t                      sys_resp_i,

  // RESULTS
  output fxu_result_t [NUM_FX_PIPES-1:0] result_o,
  output logic        [NUM_FX_PIPES-1:0] mispredict_o,
  output std_t        [NUM_FX_PIPES-1:0] std_o,
  output bq_resolve_t [NUM_FX_PIPES-1:0] resolve_o,
  output sys_req_t                       sys_o,
  output logic                           mul_start_o,
  output logic                           div_start_o
);

  logic [NUM_FX_PIPES-1:0] live;
  logic                    sys_valid;

  // ==========================================================================
  // EXECUTE
  // ==========================================================================
  always_comb begin
    sys_valid   = 1'b0;
    mul_start_o = 1'b0;
    div_start_o = 1'b0;

    for (int p = 0; p < NUM_FX_PIPES; p++) begin
      // verilator lint_off UNUSEDSIGNAL
      automatic uop_t uop = issue_i[p].rop.uop;
      // verilator lint_on UNUSEDSIGNAL
      automatic
      logic
      fetch_fault = (uop.exc.cause == EXC_INSTR_ACCESS)
                                 || (uop.exc.cause == EXC_INSTR_PAGE)
                                 || (uop.exc.cause == EXC_INSTR_MISALIGNED);
      automatic logic is_branch = (uop.fu == FU_BR);

      live[p] = valid_i[p] && !flush_i &&
          !uop_younger(issue_i[p].rop.gct, issue_i[p].rop.slot, redirect_i);

      result_o[p] = '0;
      result_o[p].valid = live[p];
      result_o[p].pdst = issue_i[p].rop.pdst;
      result_o[p].gct = issue_i[p].rop.gct;
      result_o[p].slot = issue_i[p].rop.slot;
      mispredict_o[p] = 1'b0;

      std_o[p] = '0;
      std_o[p].sq_id = issue_i[p].rop.sq_id;
      std_o[p].data = issue_i[p].rop.uop.src2_valid ? operand_i[RD_FX0_B+2*p] : '0;

      resolve_o[p] = '0;
      resolve_o[p].bq_id = issue_i[p].rop.bq_id;
      resolve_o[p].taken = branch_taken_i[p];
      resolve_o[p].target = branch_target_i[p];
      resolve_o[p].mispredict = branch_mispredict_i[p];

      if (uop.exc.valid) begin
        // Fetch and decode faults finish here with the carried cause
        result_o[p].exc  = uop.exc;
        result_o[p].tval = fetch_fault ? fault_pc_i[p] : xlen_t'(uop.imm);
      end else begin
        unique case (uop.fu)
          FU_ALU: begin
            result_o[p].write = uop.dst_valid;
            result_o[p].data  = alu_result_i[p];
          end
          FU_BR: begin
            result_o[p].write   = uop.dst_valid;
            result_o[p].data    = alu_result_i[p];
            result_o[p].taken   = branch_taken_i[p];
            result_o[p].next_pc = branch_target_i[p];
            resolve_o[p].valid  = live[p] && (br_op_e'(uop.op) != BR_JAL);
            mispredict_o[p]     = live[p] && branch_mispredict_i[p];
          end
          FU_STD: begin
            std_o[p].valid = live[p];
          end
          FU_NONE: begin
          end
          FU_SYS, FU_MUL, FU_DIV: begin
            if (p == 0) begin
              unique case (uop.fu)
                FU_SYS: begin
                  sys_valid         = live[p];
                  result_o[p].write = uop.dst_valid && !sys_resp_i.illegal;
                  result_o[p].data  = sys_resp_i.rdata;
                  if (sys_resp_i.illegal) begin
                    result_o[p].exc.valid = 1'b1;
                    result_o[p].exc.cause = sys_resp_i.virt_instr ? EXC_VIRTUAL_INSTR : EXC_ILLEGAL;
                  end
                end
                FU_MUL: begin
                  mul_start_o       = live[p];
                  result_o[p].valid = 1'b0;
                end
                default: begin
                  div_start_o       = live[p];
                  result_o[p].valid = 1'b0;
                end
              endcase
            end else begin
              result_o[p].exc.valid = 1'b1;
              result_o[p].exc.cause = EXC_ILLEGAL;
            end
          end
          default: begin
            result_o[p].exc.valid = 1'b1;
            result_o[p].exc.cause = EXC_ILLEGAL;
          end
        endcase
      end

      if (!is_branch || uop.exc.valid) begin
        resolve_o[p].valid = 1'b0;
      end
    end
  end

  // ==========================================================================
  // SYSTEM OPS
  // ==========================================================================
  logic immediate_csr;

  assign immediate_csr = (sys_op_e'(issue_i[0].rop.uop.op) == SYS_CSRRWI)
                      || (sys_op_e'(issue_i[0].rop.uop.op) == SYS_CSRRSI)
                      || (sys_op_e'(issue_i[0].rop.uop.op) == SYS_CSRRCI);

  always_comb begin
    sys_o = '0;
    sys_o.valid = sys_valid;
    sys_o.gct = issue_i[0].rop.gct;
    sys_o.slot = issue_i[0].rop.slot;
    sys_o.op = sys_op_e'(issue_i[0].rop.uop.op);
    sys_o.csr = issue_i[0].rop.uop.imm[11:0];
    sys_o.operand  = immediate_csr ? xlen_t'(issue_i[0].rop.uop.imm[16:12])
                                   : operand_i[RD_FX0_A];
    sys_o.operand2 = issue_i[0].rop.uop.src2_valid ? operand_i[RD_FX0_B] : '0;
    sys_o.rs1_zero = immediate_csr ? (issue_i[0].rop.uop.imm[16:12] == '0)
                                   : (!issue_i[0].rop.uop.src1_valid
                                      || (issue_i[0].rop.uop.src1.idx == '0));
    sys_o.rs2_zero = !issue_i[0].rop.uop.src2_valid
                  || (issue_i[0].rop.uop.src2.idx == '0);
  end

endmodule

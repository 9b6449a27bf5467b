// Directed and random testbench of enc_fxu with an ISA reference model.
module tb_fxu;
  import enc_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned FIRST_PREG = 32;
  localparam int unsigned TAGS = 32 * SLOTS;
  localparam int unsigned CSR_ENTRIES = 16;

  // ==========================================================================
  // CLOCK, RESET AND DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  flush_t                         gct_flush;
  ren_group_t                     map_rename;
  issue_t      [NUM_FX_PIPES-1:0] isu_fx_issue;
  issue_t      [NUM_LS_PIPES-1:0] isu_ls_issue;
  issue_t                         isu_fp_issue;
  logic        [NUM_FX_PIPES-1:0] isu_fx_kill;
  logic        [NUM_LS_PIPES-1:0] isu_ls_kill;
  logic                           isu_fp_kill;
  wb_t         [NUM_LS_PIPES-1:0] lsu_wb;
  wb_t                            fpu_fxu_wb;
  xlen_t       [NUM_LS_PIPES-1:0] fxu_lsu_base;
  xlen_t                          fxu_fpu_operand;
  std_t        [NUM_FX_PIPES-1:0] fxu_lsu_std;
  wakeup_t                        fxu_isu_wakeup;
  bq_resolve_t [NUM_FX_PIPES-1:0] fxu_isu_resolve;
  redirect_t                      fxu_redirect;
  finish_t     [NUM_FX_PIPES-1:0] fxu_gct_finish;
  sys_req_t                       fxu_gct_sys;
  sys_resp_t                      gct_fxu_sys;
  vaddr_t                         fxu_gct_head_pc;

  enc_fxu u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .gct_flush_i      (gct_flush),
      .gct_head_i       ('0),
      .map_rename_i     (map_rename),
      .isu_fx_issue_i   (isu_fx_issue),
      .isu_ls_issue_i   (isu_ls_issue),
      .isu_fp_issue_i   (isu_fp_issue),
      .isu_fx_kill_i    (isu_fx_kill),
      .isu_ls_kill_i    (isu_ls_kill),
      .isu_fp_kill_i    (isu_fp_kill),
      .lsu_wb_i         (lsu_wb),
      .fpu_fxu_wb_i     (fpu_fxu_wb),
      .fxu_lsu_base_o   (fxu_lsu_base),
      .fxu_fpu_operand_o(fxu_fpu_operand),
      .fxu_lsu_std_o    (fxu_lsu_std),
      .fxu_isu_wakeup_o (fxu_isu_wakeup),
      .fxu_isu_resolve_o(fxu_isu_resolve),
      .fxu_redirect_o   (fxu_redirect),
      .fxu_gct_finish_o (fxu_gct_finish),
      .fxu_gct_sys_o    (fxu_gct_sys),
      .gct_fxu_sys_i    (gct_fxu_sys),
      .fxu_gct_head_pc_o(fxu_gct_head_pc)
  );

  // ==========================================================================
  // REFERENCE MODEL STATE
  // ==========================================================================
  typedef struct {
    bit     expect_finish;
    bit     seen;
    bit     is_divide;
    bit     write;
    preg_t  pdst;
    xlen_t  data;
    exc_t   exc;
    bit     taken;
    vaddr_t next_pc;
    int     div_op;
    xlen_t  operand_a;
    xlen_t  operand_b;
    int     issue_cycle;
    int     digits;
    int     latency;  // with a free write slot, checked when not zero
  } expect_t;

  typedef struct {
    preg_t preg;
    xlen_t data;
  } reg_check_t;

  typedef struct {
    int    cycle;
    preg_t preg;
  } wakeup_record_t;

  xlen_t                   model_reg     [NUM_PREG_INT];
  vaddr_t                  model_pc      [   GCT_DEPTH];
  xlen_t                   model_csr     [ CSR_ENTRIES];
  expect_t                 scoreboard    [        TAGS];
  reg_check_t              reg_checks    [           $];
  redirect_t               redirects_seen[           $];
  int                      resolves_seen;
  bq_resolve_t             last_resolve;
  int                      cycle;
  int                      wakeup_cycle;
  preg_t                   wakeup_preg;
  int                      errors;
  int                      finishes;
  int                      divides_checked;
  int                      divide_results_checked;
  int                      digit_counts  [            33];
  wakeup_record_t          wakeup_log    [           $];
  bit                      claim_blocked [         int];  // FX0 write slot two cycles on is taken

  gct_tag_t                next_gct;
  logic       [SLOT_W-1:0] next_slot;
  preg_t                   next_preg;

  function automatic int tag_index(gct_tag_t gct, logic [SLOT_W-1:0] slot);
    return int'(gct.idx) * SLOTS + int'(slot);
  endfunction

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  // ==========================================================================
  // ISA REFERENCE FUNCTIONS
  // ==========================================================================
  function automatic xlen_t sext32(logic [31:0] value);
    return {{32{value[31]}}, value};
  endfunction

  function automatic xlen_t ref_alu(alu_op_e op, xlen_t a, xlen_t b, vaddr_t pc, logic [31:0] imm);
    logic [31:0] aw;
    aw = a[31:0];
    case (op)
      ALU_ADD:   return a + b;
      ALU_SUB:   return a - b;
      ALU_SLL:   return a << b[5:0];
      ALU_SLT:   return xlen_t'($signed(a) < $signed(b));
      ALU_SLTU:  return xlen_t'(a < b);
      ALU_XOR:   return a ^ b;
      ALU_SRL:   return a >> b[5:0];
      ALU_SRA:   return xlen_t'($signed(a) >>> b[5:0]);
      ALU_OR:    return a | b;
      ALU_AND:   return a & b;
      ALU_LUI:   return sext32(imm);
      ALU_AUIPC: return pc + sext32(imm);
      ALU_ADDW:  return sext32(aw + b[31:0]);
      ALU_SUBW:  return sext32(aw - b[31:0]);
      ALU_SLLW:  return sext32(aw << b[4:0]);
      ALU_SRLW:  return sext32(aw >> b[4:0]);
      ALU_SRAW:  return sext32(32'($signed(aw) >>> b[4:0]));
      default:   return 'x;
    endcase
  endfunction

  function automatic bit ref_branch_taken(br_op_e op, xlen_t a, xlen_t b);
    case (op)
      BR_BEQ:  return a == b;
      BR_BNE:  return a != b;
      BR_BLT:  return $signed(a) < $signed(b);
      BR_BGE:  return $signed(a) >= $signed(b);
      BR_BLTU: return a < b;
      BR_BGEU: return a >= b;
      default: return 1'b1;
    endcase
  endfunction

  function automatic xlen_t ref_mul(mul_op_e op, xlen_t a, xlen_t b);
    logic signed [127:0] wide_a;
    logic signed [127:0] wide_b;
    logic        [127:0] product;
    wide_a  = (op == MUL_MULHU) ? {64'b0, a} : {{64{a[63]}}, a};
    wide_b  = (op == MUL_MULH) ? {{64{b[63]}}, b} : {64'b0, b};
    product = wide_a * wide_b;
    case (op)
      MUL_MUL:  return product[63:0];
      MUL_MULW: return sext32(product[31:0]);
      default:  return product[127:64];
    endcase
  endfunction

  function automatic xlen_t ref_div(div_op_e op, xlen_t a, xlen_t b);
    logic [31:0] aw;
    logic [31:0] bw;
    aw = a[31:0];
    bw = b[31:0];
    case (op)
      DIV_DIV: begin
        if (b == 0) return '1;
        if (a == {1'b1, 63'b0} && b == '1) return a;
        return xlen_t'($signed(a) / $signed(b));
      end
      DIV_DIVU:  return (b == 0) ? '1 : a / b;
      DIV_REM: begin
        if (b == 0) return a;
        if (a == {1'b1, 63'b0} && b == '1) return '0;
        return xlen_t'($signed(a) % $signed(b));
      end
      DIV_REMU:  return (b == 0) ? a : a % b;
      DIV_DIVW: begin
        if (bw == 0) return '1;
        if (aw == 32'h8000_0000 && bw == '1) return sext32(aw);
        return sext32(32'($signed(aw) / $signed(bw)));
      end
      DIV_DIVUW: return (bw == 0) ? '1 : sext32(aw / bw);
      DIV_REMW: begin
        if (bw == 0) return sext32(aw);
        if (aw == 32'h8000_0000 && bw == '1) return '0;
        return sext32(32'($signed(aw) % $signed(bw)));
      end
      DIV_REMUW: return (bw == 0) ? sext32(aw) : sext32(aw % bw);
      default:   return 'x;
    endcase
  endfunction

  // Operands as the divider sees them, word forms extended from bits 31:0
  function automatic void div_magnitudes(div_op_e op, xlen_t a, xlen_t b, output xlen_t magnitude_a,
                                         output xlen_t magnitude_b);
    bit word;
    bit signed_op;
    word      = op inside {DIV_DIVW, DIV_DIVUW, DIV_REMW, DIV_REMUW};
    signed_op = op inside {DIV_DIV, DIV_REM, DIV_DIVW, DIV_REMW};
    if (word) begin
      a = signed_op ? sext32(a[31:0]) : xlen_t'(a[31:0]);
      b = signed_op ? sext32(b[31:0]) : xlen_t'(b[31:0]);
    end
    magnitude_a = (signed_op && a[63]) ? -a : a;
    magnitude_b = (signed_op && b[63]) ? -b : b;
  endfunction

  function automatic int leading_zeros(xlen_t value);
    for (int i = 63; i >= 0; i--) begin
      if (value[i]) return 63 - i;
    end
    return 64;
  endfunction

  // Radix-4 quotient digits, 0 when the divider takes the short path
  function automatic int ref_div_digits(div_op_e op, xlen_t a, xlen_t b);
    xlen_t magnitude_a;
    xlen_t magnitude_b;
    div_magnitudes(op, a, b, magnitude_a, magnitude_b);
    if (magnitude_b == 0 || magnitude_b > magnitude_a) return 0;
    return (leading_zeros(magnitude_b) - leading_zeros(magnitude_a)) / 2 + 1;
  endfunction

  // Issue to WB with a free write slot, two digits a cycle
  localparam int DIV_BASE_LATENCY = 6;

  function automatic int ref_div_latency(div_op_e op, xlen_t a, xlen_t b);
    return DIV_BASE_LATENCY + (ref_div_digits(op, a, b) + 1) / 2;
  endfunction

  // ==========================================================================
  // GCT RESPONDER FOR SYSTEM OPS
  // ==========================================================================
  // CSR addresses with bit 11 set are refused, as a virtual instruction when
  // bit 10 is set too and as illegal otherwise
  xlen_t responder_csr [CSR_ENTRIES];
  int    sys_requests;

  always_comb begin
    gct_fxu_sys.rdata   = responder_csr[fxu_gct_sys.csr[3:0]];
    gct_fxu_sys.illegal = fxu_gct_sys.valid && fxu_gct_sys.csr[11];
    gct_fxu_sys.virt_instr = fxu_gct_sys.csr[10];
  end

  always @(posedge clk) begin
    if (rst_n && fxu_gct_sys.valid) begin
      sys_requests++;
      if (!gct_fxu_sys.illegal) begin
        case (fxu_gct_sys.op)
          SYS_CSRRW, SYS_CSRRWI: responder_csr[fxu_gct_sys.csr[3:0]] <= fxu_gct_sys.operand;
          SYS_CSRRS, SYS_CSRRSI:
          if (!fxu_gct_sys.rs1_zero)
            responder_csr[fxu_gct_sys.csr[3:0]] <= gct_fxu_sys.rdata | fxu_gct_sys.operand;
          SYS_CSRRC, SYS_CSRRCI:
          if (!fxu_gct_sys.rs1_zero)
            responder_csr[fxu_gct_sys.csr[3:0]] <= gct_fxu_sys.rdata & ~fxu_gct_sys.operand;
          default: ;
        endcase
      end
    end
  end

  function automatic string divide_text(div_op_e op, xlen_t a, xlen_t b);
    return $sformatf("%s %h, %h", op.name(), a, b);
  endfunction

  // First free claim from the cycle that the free-slot latency gives
  function automatic int divide_finish_cycle(int issue_cycle, int latency);
    int claim;
    claim = issue_cycle + latency - WAKE_AHEAD;
    while (claim_blocked.exists(claim)) claim++;
    return claim + WAKE_AHEAD;
  endfunction

  // ==========================================================================
  // MONITORS
  // ==========================================================================
  always @(negedge clk) begin
    cycle++;
    if (rst_n && fxu_isu_wakeup.valid) begin
      wakeup_cycle = cycle;
      wakeup_preg  = fxu_isu_wakeup.preg;
      wakeup_log.push_back('{cycle: cycle, preg: fxu_isu_wakeup.preg});
    end

    // The divider cannot claim the slot of a one-cycle op with a
    // destination in FX0's RF, nor that of a product in its second stage
    if (rst_n && isu_fx_issue[0].valid) begin
      if (isu_fx_issue[0].rop.uop.fu == FU_MUL) claim_blocked[cycle+2] = 1'b1;
      else if (isu_fx_issue[0].rop.uop.fu != FU_DIV && isu_fx_issue[0].rop.uop.dst_valid) begin
        claim_blocked[cycle] = 1'b1;
      end
    end

    if (rst_n) begin
      while (reg_checks.size() > 0) begin
        reg_check_t check;
        check = reg_checks.pop_front();
        if (u_dut.u_rf.prf_q[check.preg] !== check.data) begin
          fail($sformatf(
               "p%0d holds %h, expected %h", check.preg, u_dut.u_rf.prf_q[check.preg], check.data));
        end
      end

      for (int p = 0; p < NUM_FX_PIPES; p++) begin
        if (fxu_gct_finish[p].valid) begin
          int i;
          i = tag_index(fxu_gct_finish[p].gct, fxu_gct_finish[p].slot);
          finishes++;
          if (!scoreboard[i].expect_finish) begin
            fail($sformatf(
                 "unexpected finish on FX%0d of gct %0d slot %0d",
                 p,
                 fxu_gct_finish[p].gct.idx,
                 fxu_gct_finish[p].slot
                 ));
          end else if (scoreboard[i].seen) begin
            fail($sformatf(
                 "second finish of gct %0d slot %0d",
                 fxu_gct_finish[p].gct.idx,
                 fxu_gct_finish[p].slot
                 ));
          end else begin
            scoreboard[i].seen = 1'b1;
            if (scoreboard[i].is_divide
                && (cycle - wakeup_cycle != WAKE_AHEAD || wakeup_preg !== scoreboard[i].pdst)) begin
              fail($sformatf("divide finished %0d cycles after its wakeup", cycle - wakeup_cycle));
            end
            if (scoreboard[i].latency != 0) begin
              int expected;
              int issued;
              issued   = scoreboard[i].issue_cycle;
              expected = divide_finish_cycle(issued, scoreboard[i].latency);
              divides_checked++;
              if (scoreboard[i].write) divide_results_checked++;
              digit_counts[scoreboard[i].digits]++;
              if (cycle != expected) begin
                fail($sformatf(
                     "%s issued in cycle %0d: WB after %0d cycles, expected %0d (%0d with a free slot)",
                     divide_text(
                         div_op_e'(scoreboard[i].div_op),
                         scoreboard[i].operand_a,
                         scoreboard[i].operand_b
                     ),
                     issued,
                     cycle - issued,
                     expected - issued,
                     scoreboard[i].latency
                     ));
              end
            end
            if (fxu_gct_finish[p].exc !== scoreboard[i].exc) begin
              fail($sformatf(
                   "gct %0d slot %0d exception %p, expected %p",
                   fxu_gct_finish[p].gct.idx,
                   fxu_gct_finish[p].slot,
                   fxu_gct_finish[p].exc,
                   scoreboard[i].exc
                   ));
            end
            if (fxu_gct_finish[p].taken !== scoreboard[i].taken
                || (scoreboard[i].taken && fxu_gct_finish[p].next_pc !== scoreboard[i].next_pc)) begin
              fail($sformatf(
                   "gct %0d slot %0d taken %b to %h, expected %b to %h",
                   fxu_gct_finish[p].gct.idx,
                   fxu_gct_finish[p].slot,
                   fxu_gct_finish[p].taken,
                   fxu_gct_finish[p].next_pc,
                   scoreboard[i].taken,
                   scoreboard[i].next_pc
                   ));
            end
            if (scoreboard[i].write) begin
              reg_checks.push_back('{preg: scoreboard[i].pdst, data: scoreboard[i].data});
            end
          end
        end
        if (fxu_isu_resolve[p].valid) begin
          resolves_seen++;
          last_resolve = fxu_isu_resolve[p];
        end
      end

      if (fxu_redirect.valid) begin
        redirects_seen.push_back(fxu_redirect);
      end
    end
  end

  // ==========================================================================
  // STIMULUS HELPERS
  // ==========================================================================
  task automatic step();
    @(posedge clk);
    #1;
    gct_flush    = '0;
    map_rename   = '0;
    isu_fx_issue = '0;
    isu_ls_issue = '0;
    isu_fp_issue = '0;
    isu_fx_kill  = '0;
    isu_ls_kill  = '0;
    isu_fp_kill  = '0;
    lsu_wb       = '0;
    fpu_fxu_wb   = '0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step();
  endtask

  function automatic void alloc_tag(output gct_tag_t gct, output logic [SLOT_W-1:0] slot);
    gct  = next_gct;
    slot = next_slot;
    if (next_slot == SLOT_W'(SLOTS - 1)) begin
      next_slot = '0;
      next_gct  = gct_next(next_gct);
    end else begin
      next_slot++;
    end
  endfunction

  // Start the next op in a new group
  function automatic void new_group();
    if (next_slot != '0) begin
      next_slot = '0;
      next_gct  = gct_next(next_gct);
    end
  endfunction

  function automatic preg_t alloc_preg();
    preg_t p;
    p = next_preg;
    next_preg = (next_preg == preg_t'(NUM_PREG_INT - 1)) ? preg_t'(FIRST_PREG) : next_preg + 1'b1;
    return p;
  endfunction

  // Random sources come from registers that only the set-up writes, so
  // ops issued together never depend on each other by accident
  function automatic preg_t random_source();
    return preg_t'($urandom_range(1, FIRST_PREG - 1));
  endfunction

  function automatic xlen_t random_value();
    xlen_t value;
    value = {$urandom, $urandom};
    case ($urandom_range(
        0, 7
    ))
      0: value = '0;
      1: value = '1;
      2: value = {1'b1, 63'b0};
      3: value = {1'b0, {63{1'b1}}};
      4: value = xlen_t'($urandom_range(0, 70));
      5: value = sext32($urandom);
      default: ;
    endcase
    return value;
  endfunction

  // Write a register through the LS0 write port, as a load would
  task automatic load_register(preg_t preg, xlen_t value);
    lsu_wb[0].valid = 1'b1;
    lsu_wb[0].is_fp = 1'b0;
    lsu_wb[0].preg  = preg;
    lsu_wb[0].data  = value;
    model_reg[preg] = value;
    step();
  endtask

  // Build an issue payload and record what the model expects of it
  function automatic issue_t make_op(fu_e fu, op_t op, bit src1_valid, preg_t psrc1, bit src2_valid,
                                     preg_t psrc2, logic [31:0] imm, bit dst_valid, preg_t pdst);
    issue_t issue;
    issue                    = '0;
    issue.valid              = 1'b1;
    issue.rop.uop.valid      = 1'b1;
    issue.rop.uop.fu         = fu;
    issue.rop.uop.op         = op;
    issue.rop.uop.src1_valid = src1_valid;
    issue.rop.uop.src1.idx   = src1_valid ? 5'd10 : 5'd0;
    issue.rop.uop.src2_valid = src2_valid;
    issue.rop.uop.src2.idx   = src2_valid ? 5'd11 : 5'd0;
    issue.rop.uop.dst_valid  = dst_valid;
    issue.rop.uop.dst.idx    = dst_valid ? 5'd12 : 5'd0;
    issue.rop.uop.imm        = imm;
    issue.rop.uop.pc_offset  = 4'($urandom_range(0, 7) * 2);
    issue.rop.uop.rvc        = 1'($urandom_range(0, 1));
    issue.rop.psrc1          = src1_valid ? psrc1 : '0;
    issue.rop.psrc2          = src2_valid ? psrc2 : '0;
    issue.rop.pdst           = dst_valid ? pdst : '0;
    issue.rop.sq_id          = lsq_id_t'($urandom);
    issue.rop.lq_id          = lsq_id_t'($urandom);
    issue.rop.bq_id          = bq_id_t'($urandom);
    alloc_tag(issue.rop.gct, issue.rop.slot);
    return issue;
  endfunction

  function automatic xlen_t source_value(issue_t issue, int which);
    if (which == 1) begin
      return issue.rop.uop.src1_valid ? model_reg[issue.rop.psrc1] : '0;
    end
    return issue.rop.uop.src2_valid ? model_reg[issue.rop.psrc2] : '0;
  endfunction

  function automatic vaddr_t op_pc(issue_t issue);
    return model_pc[issue.rop.gct.idx] + vaddr_t'(issue.rop.uop.pc_offset);
  endfunction

  // Predict the op, update the model in program order and fill the scoreboard
  function automatic void expect_op(issue_t issue, bit will_finish);
    expect_t e;
    xlen_t   a;
    xlen_t   b;
    vaddr_t  pc;
    xlen_t   imm;
    e               = '{default: '0};
    a               = source_value(issue, 1);
    b               = source_value(issue, 2);
    pc              = op_pc(issue);
    imm             = sext32(issue.rop.uop.imm);
    e.expect_finish = will_finish;
    e.pdst          = issue.rop.pdst;
    case (issue.rop.uop.fu)
      FU_ALU: begin
        e.data = ref_alu(
            alu_op_e'(issue.rop.uop.op),
            a,
            issue.rop.uop.src2_valid ? b : imm,
            pc,
            issue.rop.uop.imm
        );
        e.write = issue.rop.uop.dst_valid;
      end
      FU_BR: begin
        vaddr_t target;
        e.taken = ref_branch_taken(br_op_e'(issue.rop.uop.op), a, b);
        target  = (br_op_e'(issue.rop.uop.op) == BR_JALR) ? ((a + imm) & ~64'd1) : pc + imm;
        e.next_pc = target;
        e.data    = pc + (issue.rop.uop.rvc ? 2 : 4);
        e.write   = issue.rop.uop.dst_valid;
      end
      FU_MUL: begin
        e.data  = ref_mul(mul_op_e'(issue.rop.uop.op), a, b);
        e.write = issue.rop.uop.dst_valid;
      end
      FU_DIV: begin
        e.data      = ref_div(div_op_e'(issue.rop.uop.op), a, b);
        e.is_divide = 1'b1;
        e.write     = issue.rop.uop.dst_valid;
      end
      FU_SYS: begin
        logic  [3:0] index;
        bit          imm_form;
        xlen_t       operand;
        bit          no_write;
        index    = issue.rop.uop.imm[3:0];
        imm_form = sys_op_e'(issue.rop.uop.op) inside {SYS_CSRRWI, SYS_CSRRSI, SYS_CSRRCI};
        operand  = imm_form ? xlen_t'(issue.rop.uop.imm[16:12]) : a;
        no_write = imm_form ? (issue.rop.uop.imm[16:12] == 0) : !issue.rop.uop.src1_valid;
        if (issue.rop.uop.imm[11]) begin
          e.exc = '{valid: 1'b1, cause: issue.rop.uop.imm[10] ? EXC_VIRTUAL_INSTR : EXC_ILLEGAL};
        end else begin
          e.data  = model_csr[index];
          e.write = issue.rop.uop.dst_valid;
          case (sys_op_e'(issue.rop.uop.op))
            SYS_CSRRW, SYS_CSRRWI: model_csr[index] = operand;
            SYS_CSRRS, SYS_CSRRSI: if (!no_write) model_csr[index] = model_csr[index] | operand;
            SYS_CSRRC, SYS_CSRRCI: if (!no_write) model_csr[index] = model_csr[index] & ~operand;
            default: ;
          endcase
        end
      end
      default: ;
    endcase
    if (will_finish && e.write && e.pdst != 0) begin
      model_reg[e.pdst] = e.data;
    end
    if (scoreboard[tag_index(
            issue.rop.gct, issue.rop.slot
        )].expect_finish && !scoreboard[tag_index(
            issue.rop.gct, issue.rop.slot
        )].seen) begin
      $error("testbench reused a tag still in flight");
      $display("TEST FAILED");
      $finish;
    end
    scoreboard[tag_index(issue.rop.gct, issue.rop.slot)] = e;
  endfunction

  function automatic bit all_finished();
    for (int i = 0; i < TAGS; i++) begin
      if (scoreboard[i].expect_finish && !scoreboard[i].seen) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic drain(string test_name);
    int waited;
    waited = 0;
    while (!all_finished() && waited < 200) begin
      step();
      waited++;
    end
    idle(3);
    for (int i = 0; i < TAGS; i++) begin
      if (scoreboard[i].expect_finish && !scoreboard[i].seen) begin
        fail($sformatf("%s: tag %0d never finished", test_name, i));
      end
      scoreboard[i] = '{default: '0};
    end
  endtask

  function automatic alu_op_e random_alu_op();
    return alu_op_e'($urandom_range(0, 16));
  endfunction

  function automatic logic [31:0] random_imm(alu_op_e op);
    logic [11:0] short_imm;
    short_imm = 12'($urandom);
    if (op inside {ALU_LUI, ALU_AUIPC}) return {20'($urandom), 12'b0};
    return {{20{short_imm[11]}}, short_imm};
  endfunction

  // ==========================================================================
  // TESTS
  // ==========================================================================
  task automatic test_alu_random(int count);
    for (int n = 0; n < count; n++) begin
      for (int p = 0; p < NUM_FX_PIPES; p++) begin
        alu_op_e op;
        bit      use_reg;
        issue_t  issue;
        op = random_alu_op();
        use_reg = (op inside {ALU_SUB, ALU_SUBW})
               || (!(op inside {ALU_LUI, ALU_AUIPC}) && ($urandom_range(0, 2) != 0));
        issue = make_op(
            FU_ALU,
            op,
            !(op inside {ALU_LUI, ALU_AUIPC}),
            random_source(),
            use_reg,
            random_source(),
            random_imm(
                op
            ),
            1'b1,
            alloc_preg()
        );
        expect_op(issue, 1'b1);
        isu_fx_issue[p] = issue;
      end
      step();
    end
    drain("alu random");
  endtask

  // Each op reads the result of the op issued in the cycle before
  task automatic test_dependent_chain(int length);
    preg_t last;
    preg_t history[3];
    last = random_source();
    history = '{default: random_source()};
    for (int n = 0; n < length; n++) begin
      int      p;
      alu_op_e op;
      issue_t  issue;
      preg_t   dst;
      p  = $urandom_range(0, NUM_FX_PIPES - 1);
      op = ($urandom_range(0, 1) == 1) ? ALU_ADD : random_alu_op();
      if (op inside {ALU_LUI, ALU_AUIPC}) op = ALU_XOR;
      dst   = alloc_preg();
      // The second source is one, two or three ops back, or a quiet register
      issue = make_op(FU_ALU, op, 1'b1, last, 1'b1, history[$urandom_range(0, 2)], '0, 1'b1, dst);
      if ($urandom_range(0, 3) == 0) issue.rop.psrc2 = random_source();
      expect_op(issue, 1'b1);
      isu_fx_issue[p] = issue;
      history[2] = history[1];
      history[1] = history[0];
      history[0] = dst;
      last = dst;
      step();
    end
    drain("dependent chain");
  endtask

  // Load data on lsu_wb in the consumer's RF cycle, FP results likewise
  task automatic test_late_bypass(int count);
    for (int n = 0; n < count; n++) begin
      preg_t  loaded;
      preg_t  from_fp;
      xlen_t  value;
      issue_t issue;
      loaded = alloc_preg();
      from_fp = alloc_preg();
      value = random_value();
      lsu_wb[n%2] = '{valid: 1'b1, is_fp: 1'b0, preg: loaded, data: value};
      model_reg[loaded] = value;
      value = random_value();
      fpu_fxu_wb = '{valid: 1'b1, is_fp: 1'b0, preg: from_fp, data: value};
      model_reg[from_fp] = value;
      issue = make_op(FU_ALU, ALU_ADD, 1'b1, loaded, 1'b1, from_fp, '0, 1'b1, alloc_preg());
      expect_op(issue, 1'b1);
      isu_fx_issue[n%2] = issue;
      step();
    end
    drain("late bypass");
  endtask

  // LS base and FP operand read an ALU result issued one cycle earlier
  task automatic test_operand_ports(int count);
    for (int n = 0; n < count; n++) begin
      issue_t producer;
      issue_t consumer;
      preg_t  dst;
      int     port;
      xlen_t  expected;
      dst = alloc_preg();
      producer =
          make_op(FU_ALU, ALU_ADD, 1'b1, random_source(), 1'b1, random_source(), '0, 1'b1, dst);
      expect_op(producer, 1'b1);
      isu_fx_issue[n%2] = producer;
      step();
      port                        = $urandom_range(0, 2);
      consumer                    = '0;
      consumer.valid              = 1'b1;
      consumer.rop.uop.src1_valid = 1'b1;
      consumer.rop.psrc1          = dst;
      if (port < 2) isu_ls_issue[port] = consumer;
      else isu_fp_issue = consumer;
      expected = model_reg[dst];
      step();
      #2;
      if (port < 2 && fxu_lsu_base[port] !== expected) begin
        fail($sformatf("LS%0d base %h, expected %h", port, fxu_lsu_base[port], expected));
      end
      if (port == 2 && fxu_fpu_operand !== expected) begin
        fail($sformatf("FP operand %h, expected %h", fxu_fpu_operand, expected));
      end
    end
    drain("operand ports");
  endtask

  // Store data goes to the SQ in EX
  task automatic test_store_data(int count);
    for (int n = 0; n < count; n++) begin
      issue_t issue;
      int     p;
      p     = n % 2;
      issue = make_op(FU_STD, '0, 1'b1, random_source(), 1'b1, random_source(), '0, 1'b0, '0);
      expect_op(issue, 1'b1);
      isu_fx_issue[p] = issue;
      step();
      #2;
      if (!fxu_lsu_std[p].valid || fxu_lsu_std[p].sq_id !== issue.rop.sq_id
          || fxu_lsu_std[p].data !== model_reg[issue.rop.psrc2]) begin
        fail($sformatf("STD on FX%0d wrote %p", p, fxu_lsu_std[p]));
      end
    end
    drain("store data");
  endtask

  // A branch in the given slot and pipe; younger ops behind it are dropped
  // JALR with any 12-bit immediate and a wrong target that differs in one bit
  bit jalr_any_target;

  task automatic branch_case(int pipe, int slot, bit mispredict, br_op_e op);
    issue_t branch;
    issue_t younger;
    issue_t older;
    xlen_t  a;
    xlen_t  b;
    bit     taken;
    vaddr_t target;
    vaddr_t correct;
    int     seen_before;
    int     resolves_before;
    new_group();
    next_slot = SLOT_W'(slot);
    if (slot > 0) begin
      // An older op of the same group must survive
      next_slot = SLOT_W'(slot - 1);
      older = make_op(FU_ALU, ALU_ADD, 1'b1, random_source(), 1'b0, '0, 32'd5, 1'b1, alloc_preg());
      expect_op(older, 1'b1);
      isu_fx_issue[1-pipe] = older;
      step();
    end
    branch = make_op(
        FU_BR,
        op,
        op != BR_JAL,
        random_source(),
        !(op inside {BR_JAL, BR_JALR}),
        random_source(),
        32'($urandom_range(
            0, 200
        ) * 2),
        1'b1,
        alloc_preg()
    );
    if (jalr_any_target) begin
      branch.rop.uop.imm = 32'($urandom_range(0, 4095)) - 32'd2048;
    end
    a = source_value(branch, 1);
    b = source_value(branch, 2);
    taken = ref_branch_taken(op, a, b);
    target = (op == BR_JALR) ? ((a + sext32(branch.rop.uop.imm)) & ~64'd1) :
        op_pc(branch) + sext32(branch.rop.uop.imm);
    correct = taken ? target : op_pc(branch) + (branch.rop.uop.rvc ? 2 : 4);
    branch.pred_taken = mispredict ? !taken : taken;
    branch.pred_target = (mispredict && taken) ? target + 64'd16 : target;
    if (jalr_any_target && mispredict) begin
      branch.pred_target = target ^ (64'd2 << $urandom_range(0, 62));
    end
    if (mispredict && taken && ($urandom_range(0, 1) == 1)) begin
      // Right direction, wrong target
      branch.pred_taken = 1'b1;
    end
    expect_op(branch, 1'b1);
    resolves_before = resolves_seen;
    isu_fx_issue[pipe] = branch;
    step();
    younger = make_op(FU_ALU, ALU_ADD, 1'b1, random_source(), 1'b0, '0, 32'd7, 1'b1, alloc_preg());
    expect_op(younger, !(mispredict && op != BR_JAL));
    isu_fx_issue[1-pipe] = younger;
    seen_before = redirects_seen.size();
    step();
    step();
    step();
    if (mispredict && op != BR_JAL) begin
      if (redirects_seen.size() != seen_before + 1) begin
        fail($sformatf(
             "branch pipe %0d slot %0d: %0d redirects",
             pipe,
             slot,
             redirects_seen.size() - seen_before
             ));
      end else begin
        redirect_t r;
        r = redirects_seen[$];
        if (r.gct !== branch.rop.gct || r.slot !== branch.rop.slot || r.target !== correct
            || r.bq_id !== branch.rop.bq_id || r.lq_id !== branch.rop.lq_id || r.sq_id !== branch.rop.sq_id
            || r.br_pc !== op_pc(
                branch
            ) || r.taken !== taken) begin
          fail($sformatf("branch pipe %0d slot %0d: redirect %p", pipe, slot, r));
        end
      end
    end else if (redirects_seen.size() != seen_before) begin
      fail($sformatf("branch pipe %0d slot %0d: unexpected redirect", pipe, slot));
    end
    // Every branch but JAL resolves once to the ISU with its outcome
    if (resolves_seen - resolves_before != ((op != BR_JAL) ? 1 : 0)) begin
      fail($sformatf("branch pipe %0d slot %0d op %0d: %0d resolves", pipe, slot, op,
                     resolves_seen - resolves_before));
    end else if (op != BR_JAL
                 && (last_resolve.bq_id !== branch.rop.bq_id || last_resolve.taken !== taken
                     || last_resolve.mispredict !== mispredict
                     || (taken && last_resolve.target !== target))) begin
      fail($sformatf("branch pipe %0d slot %0d: resolve %p", pipe, slot, last_resolve));
    end
    drain("branch");
  endtask

  task automatic test_branches();
    for (int pipe = 0; pipe < NUM_FX_PIPES; pipe++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int kind = 0; kind < 8; kind++) begin
          branch_case(pipe, slot, 1'b1, br_op_e'(kind));
          branch_case(pipe, slot, 1'b0, br_op_e'(kind));
        end
      end
    end
    jalr_any_target = 1'b1;
    for (int n = 0; n < 200; n++) begin
      branch_case($urandom_range(0, NUM_FX_PIPES - 1), $urandom_range(0, SLOTS - 1),
                  1'($urandom_range(0, 1)), BR_JALR);
    end
    jalr_any_target = 1'b0;
  endtask

  // Both pipes mispredict in one cycle: the older branch wins
  task automatic test_double_mispredict(int count);
    for (int n = 0; n < count; n++) begin
      issue_t first;
      issue_t second;
      int     older_pipe;
      int     seen_before;
      new_group();
      first = make_op(FU_BR, BR_BEQ, 1'b1, 7'd1, 1'b1, 7'd1, 32'd64, 1'b0, '0);
      second = make_op(FU_BR, BR_BEQ, 1'b1, 7'd1, 1'b1, 7'd1, 32'd128, 1'b0, '0);
      first.pred_taken = 1'b0;
      second.pred_taken = 1'b0;
      expect_op(first, 1'b1);
      expect_op(second, 1'b0);
      older_pipe                 = $urandom_range(0, 1);
      isu_fx_issue[older_pipe]   = first;
      isu_fx_issue[1-older_pipe] = second;
      seen_before                = redirects_seen.size();
      idle(4);
      if (redirects_seen.size() != seen_before + 1
          || redirects_seen[$].gct !== first.rop.gct || redirects_seen[$].slot !== first.rop.slot) begin
        fail("double mispredict did not pick the older branch");
      end
      drain("double mispredict");
    end
  endtask

  // Multiplies back to back on FX0, consumers on FX1 at the multiply latency
  task automatic test_multiply(int count);
    for (int n = 0; n < count; n++) begin
      issue_t  issue;
      preg_t   a;
      preg_t   b;
      mul_op_e op;
      a = alloc_preg();
      b = alloc_preg();
      lsu_wb[0] = '{valid: 1'b1, is_fp: 1'b0, preg: a, data: random_value()};
      lsu_wb[1] = '{valid: 1'b1, is_fp: 1'b0, preg: b, data: random_value()};
      model_reg[a] = lsu_wb[0].data;
      model_reg[b] = lsu_wb[1].data;
      step();
      if (n % 3 == 2) begin
        // Sources from ALU ops of the cycle before, through the WB bypass.
        // The idle cycles keep the ALU op on FX0 out of an earlier
        // product's write slot, as the ISU does.
        issue_t producer_a;
        issue_t producer_b;
        idle(3);
        producer_a = make_op(FU_ALU, ALU_XOR, 1'b1, a, 1'b0, '0, 32'h3C3, 1'b1, alloc_preg());
        producer_b = make_op(FU_ALU, ALU_ADD, 1'b1, b, 1'b0, '0, 32'h1F, 1'b1, alloc_preg());
        expect_op(producer_a, 1'b1);
        expect_op(producer_b, 1'b1);
        isu_fx_issue[n%2]   = producer_a;
        isu_fx_issue[1-n%2] = producer_b;
        a = producer_a.rop.pdst;
        b = producer_b.rop.pdst;
        step();
      end
      op    = mul_op_e'($urandom_range(0, 4));
      issue = make_op(FU_MUL, op, 1'b1, a, 1'b1, b, '0, 1'b1, alloc_preg());
      expect_op(issue, 1'b1);
      isu_fx_issue[0] = issue;
      step();
      if (n % 4 == 1) begin
        // An op without a destination lands in the product's WB cycle
        issue_t no_destination;
        step();
        if (n % 8 == 1) begin
          no_destination =
              make_op(FU_STD, '0, 1'b1, random_source(), 1'b1, random_source(), '0, 1'b0, '0);
        end else begin
          no_destination =
              make_op(FU_BR, BR_BEQ, 1'b1, random_source(), 1'b1, random_source(), 32'd8, 1'b0, '0);
          no_destination.pred_taken = ref_branch_taken(BR_BEQ, source_value(no_destination, 1),
                                                       source_value(no_destination, 2));
          no_destination.pred_target = op_pc(no_destination) + 64'd8;
        end
        expect_op(no_destination, 1'b1);
        isu_fx_issue[0] = no_destination;
        step();
      end
      if (n % 4 == 0) begin
        issue_t consumer;
        preg_t  product;
        product = scoreboard[tag_index(issue.rop.gct, issue.rop.slot)].pdst;
        idle(2);
        consumer = make_op(FU_ALU, ALU_XOR, 1'b1, product, 1'b0, '0, 32'h5A5, 1'b1, alloc_preg());
        expect_op(consumer, 1'b1);
        isu_fx_issue[1] = consumer;
        step();
      end
    end
    drain("multiply");
  endtask

  // Scoreboard entry of a divide about to be issued, with its operands and
  // the latency the formula gives
  function automatic void expect_divide(issue_t issue, bit will_finish);
    int      i;
    div_op_e op;
    xlen_t   a;
    xlen_t   b;
    expect_op(issue, will_finish);
    i  = tag_index(issue.rop.gct, issue.rop.slot);
    op = div_op_e'(issue.rop.uop.op);
    a  = source_value(issue, 1);
    b  = source_value(issue, 2);
    scoreboard[i].div_op      = int'(op);
    scoreboard[i].operand_a   = a;
    scoreboard[i].operand_b   = b;
    scoreboard[i].issue_cycle = cycle;
    scoreboard[i].digits      = ref_div_digits(op, a, b);
    scoreboard[i].latency     = will_finish ? ref_div_latency(op, a, b) : 0;
  endfunction

  // A register read on the LS0 base port in RF, taken in A0
  task automatic read_register(preg_t preg, output xlen_t value);
    issue_t reader;
    reader                    = '0;
    reader.valid              = 1'b1;
    reader.rop.uop.src1_valid = 1'b1;
    reader.rop.psrc1          = preg;
    isu_ls_issue[0]           = reader;
    step();
    #2;
    value = fxu_lsu_base[0];
  endtask

  task automatic check_register(preg_t preg, xlen_t expected, string what);
    xlen_t value;
    read_register(preg, value);
    if (value !== expected) begin
      fail($sformatf("%s: p%0d reads %h, expected %h", what, preg, value, expected));
    end
  endtask

  // Wait for a divide's finish and read its destination
  task automatic await_divide(issue_t issue);
    int i;
    int waited;
    i = tag_index(issue.rop.gct, issue.rop.slot);
    waited = 0;
    while (!scoreboard[i].seen && waited < 80) begin
      step();
      waited++;
    end
    if (scoreboard[i].seen && issue.rop.uop.dst_valid) begin
      check_register(issue.rop.pdst, scoreboard[i].data,
                     divide_text(div_op_e'(scoreboard[i].div_op), scoreboard[i].operand_a,
                                 scoreboard[i].operand_b));
    end
  endtask

  // Two sources loaded through the LS write ports in one cycle
  task automatic load_pair(preg_t a, xlen_t value_a, preg_t b, xlen_t value_b);
    lsu_wb[0] = '{valid: 1'b1, is_fp: 1'b0, preg: a, data: value_a};
    lsu_wb[1] = '{valid: 1'b1, is_fp: 1'b0, preg: b, data: value_b};
    model_reg[a] = value_a;
    model_reg[b] = value_b;
    step();
  endtask

  // One divide alone on FX0, so its write slot is free
  task automatic divide_alone(div_op_e op, xlen_t value_a, xlen_t value_b);
    issue_t issue;
    preg_t  a;
    preg_t  b;
    a = alloc_preg();
    b = alloc_preg();
    load_pair(a, value_a, b, value_b);
    issue = make_op(FU_DIV, op, 1'b1, a, 1'b1, b, '0, 1'b1, alloc_preg());
    expect_divide(issue, 1'b1);
    isu_fx_issue[0] = issue;
    step();
    await_divide(issue);
  endtask

  // Divides one at a time while FX0 keeps issuing ALU ops
  task automatic test_divide(int count);
    for (int n = 0; n < count; n++) begin
      issue_t  issue;
      preg_t   a;
      preg_t   b;
      div_op_e op;
      int      waited;
      xlen_t   value_a;
      xlen_t   value_b;
      a = alloc_preg();
      b = alloc_preg();
      value_a = random_value();
      value_b = random_value();
      case ($urandom_range(
          0, 5
      ))
        0: value_b = '0;
        1: begin
          value_a = {1'b1, 63'b0};
          value_b = '1;
        end
        2: begin
          value_a = sext32(32'h8000_0000);
          value_b = '1;
        end
        3: value_b = xlen_t'($urandom_range(1, 9));
        default: ;
      endcase
      load_pair(a, value_a, b, value_b);
      op    = div_op_e'($urandom_range(0, 7));
      issue = make_op(FU_DIV, op, 1'b1, a, 1'b1, b, '0, 1'b1, alloc_preg());
      expect_divide(issue, 1'b1);
      isu_fx_issue[0] = issue;
      step();
      waited = 0;
      while (!scoreboard[tag_index(
          issue.rop.gct, issue.rop.slot
      )].seen && waited < 100) begin
        if ($urandom_range(0, 1) == 1) begin
          issue_t filler;
          // Store data has no destination and may meet the quotient in WB
          if ($urandom_range(0, 2) == 0) begin
            filler =
                make_op(FU_STD, '0, 1'b1, random_source(), 1'b1, random_source(), '0, 1'b0, '0);
          end else begin
            filler = make_op(FU_ALU, ALU_ADD, 1'b1, random_source(), 1'b0, '0, 32'd3, 1'b1,
                             alloc_preg());
          end
          expect_op(filler, 1'b1);
          isu_fx_issue[0] = filler;
        end
        #1;
        if (fxu_isu_wakeup.valid) begin
          // A consumer issued at the wakeup reads the quotient on the EX
          // bypass, one issued a cycle later on the RF bypass
          issue_t consumer;
          step();
          consumer =
              make_op(FU_ALU, ALU_ADD, 1'b1, issue.rop.pdst, 1'b0, '0, 32'd1, 1'b1, alloc_preg());
          expect_op(consumer, 1'b1);
          isu_fx_issue[1] = consumer;
          waited++;
          if (n % 2 == 1) begin
            step();
            consumer = make_op(FU_ALU, ALU_SUB, 1'b1, issue.rop.pdst, 1'b1, random_source(), '0,
                               1'b1, alloc_preg());
            expect_op(consumer, 1'b1);
            isu_fx_issue[1] = consumer;
            waited++;
          end
        end
        step();
        waited++;
      end
    end
    drain("divide");
  endtask

  // A value whose magnitude has the given number of significant bits, the
  // word forms' operands in bits 31:0 with stale or extended upper halves
  function automatic xlen_t width_value(int width, bit negative, bit word);
    xlen_t value;
    value = {$urandom, $urandom};
    if (width < 64) value = value & ((xlen_t'(1) << width) - 1);
    if (width > 0) value[width-1] = 1'b1;
    if (negative) value = -value;
    if (word) begin
      case ($urandom_range(0, 2))
        0: value = sext32(value[31:0]);
        1: value = xlen_t'(value[31:0]);
        default: value[63:32] = $urandom;
      endcase
    end
    return value;
  endfunction

  function automatic xlen_t random_width_value(bit word);
    return width_value($urandom_range(0, word ? 32 : 64), 1'($urandom_range(0, 1)), word);
  endfunction

  // Divides without a destination still announce, naming register 0
  task automatic test_divide_no_destination();
    for (int op = 0; op < 8; op++) begin
      for (int n = 0; n < 2; n++) begin
        issue_t issue;
        preg_t  a;
        preg_t  b;
        a = alloc_preg();
        b = alloc_preg();
        load_pair(a, random_width_value(1'b0), b, random_width_value(1'b0));
        issue = make_op(FU_DIV, op, 1'b1, a, 1'b1, b, '0, 1'b0, '0);
        expect_divide(issue, 1'b1);
        isu_fx_issue[0] = issue;
        step();
        await_divide(issue);
      end
    end
    drain("divide without destination");
  endtask

  // Every pair of operand widths and signs with every op
  task automatic test_divide_widths();
    for (int op = 0; op < 8; op++) begin
      bit word;
      int widest;
      word   = div_op_e'(op) inside {DIV_DIVW, DIV_DIVUW, DIV_REMW, DIV_REMUW};
      widest = word ? 32 : 64;
      for (int width_a = 0; width_a <= widest; width_a++) begin
        for (int width_b = 0; width_b <= widest; width_b++) begin
          for (int signs = 0; signs < 4; signs++) begin
            divide_alone(div_op_e'(op), width_value(width_a, signs[0], word),
                         width_value(width_b, signs[1], word));
          end
        end
      end
    end
    drain("divide widths");
  endtask

  // Corner operand pairs, each with every op
  task automatic test_divide_corners();
    xlen_t x;
    xlen_t corner_a[$];
    xlen_t corner_b[$];
    x = {1'b0, 31'($urandom), $urandom};
    corner_a = '{
        // most negative by -1, 64-bit and word, word with stale upper halves
        {1'b1, 63'b0}, sext32(32'h8000_0000), {$urandom, 32'h8000_0000},
        // zero divisor
        x, -x, '0, {1'b1, 63'b0}, {$urandom, $urandom},
        // divisor 1 and -1
        x, -x, x, -x, {1'b1, 63'b0}, '1,
        // equal operands
        x, -x, -x, {1'b1, 63'b0}, '1, 64'd1,
        // all ones
        '1, '1, '1, 64'd1,
        // word forms with stale upper halves in both sources
        {$urandom, 32'd100}, {$urandom, 32'hFFFF_FF9C}, {$urandom, 32'd7}, {32'h7FFF_FFFF, 32'd0},
        // one digit
        64'd3, 64'd7, 64'd2, -64'd3,
        // 32 digits
        '1, {1'b1, 63'b0}, {1'b1, 63'b0}, {1'b0, {63{1'b1}}},
        // even digits (2, 16) and odd digits (3, 17, 31)
        64'd8, 64'd4, 64'h8000_0000, 64'd16, 64'd32, 64'h1_0000_0000, {4'b0001, 60'b0}
    };
    corner_b = '{
        '1, '1, {$urandom, 32'hFFFF_FFFF},
        '0, '0, '0, '0, {$urandom, 32'h0},
        64'd1, 64'd1, '1, '1, 64'd1, 64'd1,
        x, -x, x, {1'b1, 63'b0}, '1, 64'd1,
        '1, 64'd1, 64'd3, '1,
        {$urandom, 32'd7}, {$urandom, 32'd7}, {$urandom, 32'd100}, {32'h8000_0000, 32'd0},
        64'd1, 64'd4, 64'd2, 64'd2,
        64'd1, 64'd1, '1, 64'd1,
        64'd1, 64'd1, 64'd1, 64'd1, 64'd1, 64'd1, 64'd1
    };
    if (corner_a.size() != corner_b.size()) fail("corner operand lists differ in length");
    for (int c = 0; c < corner_a.size(); c++) begin
      for (int op = 0; op < 8; op++) begin
        divide_alone(div_op_e'(op), corner_a[c], corner_b[c]);
      end
    end
    drain("divide corners");
  endtask

  typedef struct {
    div_op_e op;
    xlen_t   a;
    xlen_t   b;
    int      digits;
    int      cycles;
  } latency_example_t;

  // Latency table of the FXU note, against the formula and the unit
  task automatic test_divide_examples();
    latency_example_t examples[$];
    examples = '{
        '{DIV_DIVU, 64'd100, 64'd7, 3, 8},
        '{DIV_DIV, -64'd100, 64'd7, 3, 8},
        '{DIV_REM, 64'd7, -64'd100, 0, 6},
        '{DIV_DIVU, 64'd0, 64'd5, 0, 6},
        '{DIV_DIVU, 64'd9, 64'd12, 0, 6},
        '{DIV_DIV, 64'd5, 64'd0, 0, 6},
        '{DIV_DIVU, 64'd1, 64'd1, 1, 7},
        '{DIV_REMU, 64'd9, 64'd9, 1, 7},
        '{DIV_DIVU, 64'd15, 64'd4, 1, 7},
        '{DIV_DIVU, {1'b1, 63'b0}, {3'b001, 61'b0}, 2, 7},
        '{DIV_DIVU, 64'd1000, 64'd3, 5, 9},
        '{DIV_DIVU, 64'h1_0000_0000, 64'd1, 17, 15},
        '{DIV_REMU, {11'b0, {53{1'b1}}}, 64'd300, 23, 18},
        '{DIV_REMU, {11'b0, {53{1'b1}}}, 64'd512, 22, 17},
        '{DIV_DIVU, '1, 64'd3, 32, 22},
        '{DIV_DIVU, '1, 64'd1, 32, 22},
        '{DIV_DIV, {1'b1, 63'b0}, '1, 32, 22},
        '{DIV_DIVW, 64'hFFFF_FFFF_8000_0000, '1, 16, 14},
        '{DIV_DIVUW, 64'hFFFF_FFFF, 64'd1, 16, 14},
        '{DIV_DIVUW, 64'h1234_5678_0000_0010, 64'd3, 2, 7},
        '{DIV_REMW, 64'h0000_0000_FFFF_FFFB, 64'd2, 1, 7},
        '{DIV_REMUW, 64'h55, 64'h1_0000_0000, 0, 6}
    };
    foreach (examples[e]) begin
      if (ref_div_digits(examples[e].op, examples[e].a, examples[e].b) != examples[e].digits
          || ref_div_latency(examples[e].op, examples[e].a, examples[e].b) != examples[e].cycles) begin
        fail($sformatf("latency example %0d (%s): formula gives %0d digits and %0d cycles, table %0d and %0d",
                       e, divide_text(examples[e].op, examples[e].a, examples[e].b),
                       ref_div_digits(examples[e].op, examples[e].a, examples[e].b),
                       ref_div_latency(examples[e].op, examples[e].a, examples[e].b),
                       examples[e].digits, examples[e].cycles));
      end
      divide_alone(examples[e].op, examples[e].a, examples[e].b);
    end
    drain("divide examples");
  endtask

  // A divide dropped by a flush or by an older mispredict at the given
  // offset from its issue cycle, then the next divide at the first cycle
  // the ISU may select it. ALU ops on FX0 hold the divide in WAIT for the
  // given number of cycles.
  task automatic divide_dropped(div_op_e op, xlen_t value_a, xlen_t value_b, int waits, int offset,
                                bit by_redirect);
    issue_t branch;
    issue_t divide;
    issue_t next;
    issue_t fillers      [$];
    int     filler_offset[$];
    preg_t  a;
    preg_t  b;
    preg_t  dst;
    preg_t  next_a;
    preg_t  next_b;
    xlen_t  old_value;
    xlen_t  quotient;
    int     write_offset;
    int     announce_offset;
    int     issue_cycle;
    int     next_offset;
    int     redirects_before;
    string  what;
    a         = alloc_preg();
    b         = alloc_preg();
    dst       = alloc_preg();
    next_a    = alloc_preg();
    next_b    = alloc_preg();
    old_value = random_value();
    fpu_fxu_wb = '{valid: 1'b1, is_fp: 1'b0, preg: dst, data: old_value};
    model_reg[dst] = old_value;
    load_pair(a, value_a, b, value_b);
    load_pair(next_a, random_width_value(1'b0), next_b, random_width_value(1'b0));
    what = $sformatf("%s with %0d WAIT cycles %s at offset %0d", divide_text(op, value_a, value_b),
                     waits, by_redirect ? "redirected" : "flushed", offset);

    write_offset    = ref_div_latency(op, value_a, value_b) + waits;
    announce_offset = write_offset - WAKE_AHEAD;
    next_offset     = offset + 1;
    if (by_redirect && next_offset > write_offset) next_offset = write_offset;
    quotient = ref_div(op, value_a, value_b);

    // After a flush the next divide is a new op. Before a redirect it is
    // an older op that the ISU held, so it may issue in the cycle of the
    // redirect once the dropped divide has announced. The ALU ops are
    // older than the branch too and survive it.
    new_group();
    if (by_redirect) begin
      next = make_op(FU_DIV, div_op_e'($urandom_range(0, 7)), 1'b1, next_a, 1'b1, next_b, '0, 1'b1,
                     alloc_preg());
      expect_divide(next, 1'b1);
    end
    for (int w = 0; w < waits; w++) begin
      int     at;
      issue_t filler;
      // In RF in the cycles that the divide would claim
      at = announce_offset - waits + w - 1;
      if (at < next_offset) begin
        filler = make_op(FU_ALU, ALU_ADD, 1'b1, random_source(), 1'b0, '0, 32'd5, 1'b1,
                         alloc_preg());
        expect_op(filler, by_redirect || offset < at || offset > at + 3);
        fillers.push_back(filler);
        filler_offset.push_back(at);
      end
    end
    if (by_redirect) begin
      branch = make_op(FU_BR, BR_BEQ, 1'b1, 7'd1, 1'b1, 7'd1, 32'd64, 1'b0, '0);
      branch.pred_taken = 1'b0;
      expect_op(branch, 1'b1);
      if (offset % 2 == 1) new_group();
    end
    divide = make_op(FU_DIV, op, 1'b1, a, 1'b1, b, '0, 1'b1, dst);
    expect_divide(divide, 1'b0);
    if (!by_redirect) begin
      next = make_op(FU_DIV, div_op_e'($urandom_range(0, 7)), 1'b1, next_a, 1'b1, next_b, '0, 1'b1,
                     alloc_preg());
      expect_divide(next, 1'b1);
    end
    redirects_before = redirects_seen.size();
    wakeup_log.delete();

    // Offsets count from the issue cycle, which is three steps ahead
    issue_cycle = cycle + 3;
    for (int step_offset = -3; step_offset <= next_offset; step_offset++) begin
      if (step_offset == 0) isu_fx_issue[0] = divide;
      foreach (fillers[f]) if (step_offset == filler_offset[f]) isu_fx_issue[0] = fillers[f];
      if (!by_redirect && step_offset == offset - 1) gct_flush.valid = 1'b1;
      if (by_redirect && step_offset == offset - 3) isu_fx_issue[1] = branch;
      if (step_offset == next_offset) begin
        scoreboard[tag_index(next.rop.gct, next.rop.slot)].issue_cycle = cycle;
        isu_fx_issue[0] = next;
      end
      step();
    end
    await_divide(next);

    if (by_redirect && redirects_seen.size() != redirects_before + 1) begin
      fail($sformatf("%s: %0d redirects", what, redirects_seen.size() - redirects_before));
    end
    foreach (wakeup_log[w]) begin
      if (wakeup_log[w].preg == dst
          && (wakeup_log[w].cycle != issue_cycle + announce_offset || offset < announce_offset)) begin
        fail($sformatf("%s: wakeup in cycle %0d after issue", what, wakeup_log[w].cycle - issue_cycle));
      end
    end
    if (offset > announce_offset) begin
      int announced;
      announced = 0;
      foreach (wakeup_log[w]) if (wakeup_log[w].preg == dst) announced++;
      if (announced != 1) fail($sformatf("%s: %0d wakeups before the drop", what, announced));
    end

    // The WB register writes the file even when its op is dropped in WB
    if (offset == write_offset) begin
      xlen_t value;
      read_register(dst, value);
      if (value === quotient) model_reg[dst] = quotient;
      else if (value !== old_value) begin
        fail($sformatf("%s: p%0d reads %h, expected %h or %h", what, dst, value, old_value,
                       quotient));
      end
    end else begin
      check_register(dst, old_value, what);
    end
    drain("divide dropped");
  endtask

  task automatic test_divide_dropped();
    div_op_e ops[4];
    xlen_t   dividends[4];
    xlen_t   divisors[4];
    // short path, zero divisor, one digit, 32 digits
    ops       = '{DIV_REM, DIV_DIVU, DIV_DIVW, DIV_DIV};
    dividends = '{64'd7, 64'd5, {$urandom, 32'd9}, {1'b1, 63'b0}};
    divisors  = '{-64'd100, 64'd0, {$urandom, 32'd7}, '1};
    for (int d = 0; d < 4; d++) begin
      for (int waits = 0; waits <= 2; waits += 2) begin
        int last;
        last = ref_div_latency(ops[d], dividends[d], divisors[d]) + waits;
        for (int offset = 0; offset <= last; offset++) begin
          divide_dropped(ops[d], dividends[d], divisors[d], waits, offset, 1'b0);
          divide_dropped(ops[d], dividends[d], divisors[d], waits, offset, 1'b1);
        end
      end
    end
  endtask

  // The next divide issued gap cycles after the ISU's earliest cycle,
  // WAKE_AHEAD cycles past the first's wakeup. Gaps down to -WAKE_AHEAD
  // are taken too, because the divider is idle again by the next divide's
  // EX when it issues in the wakeup cycle.
  task automatic divide_pair(div_op_e first_op, xlen_t first_a, xlen_t first_b, div_op_e second_op,
                             xlen_t second_a, xlen_t second_b, int gap);
    issue_t first;
    issue_t second;
    preg_t  a;
    preg_t  b;
    preg_t  c;
    preg_t  d;
    int     waited;
    a = alloc_preg();
    b = alloc_preg();
    c = alloc_preg();
    d = alloc_preg();
    load_pair(a, first_a, b, first_b);
    load_pair(c, second_a, d, second_b);
    first = make_op(FU_DIV, first_op, 1'b1, a, 1'b1, b, '0, 1'b1, alloc_preg());
    expect_divide(first, 1'b1);
    isu_fx_issue[0] = first;
    step();
    waited = 0;
    while ((wakeup_cycle <= scoreboard[tag_index(first.rop.gct, first.rop.slot)].issue_cycle
            || wakeup_preg != first.rop.pdst) && waited < 80) begin
      step();
      waited++;
    end
    if (waited == 80) begin
      fail($sformatf("%s: no wakeup", divide_text(first_op, first_a, first_b)));
      drain("divide pair");
      return;
    end
    repeat (wakeup_cycle + WAKE_AHEAD + gap - cycle) step();
    second = make_op(FU_DIV, second_op, 1'b1, c, 1'b1, d, '0, 1'b1, alloc_preg());
    expect_divide(second, 1'b1);
    isu_fx_issue[0] = second;
    step();
    await_divide(first);
    await_divide(second);
    drain("divide pair");
  endtask

  task automatic test_divide_back_to_back(int count);
    for (int n = 0; n < count; n++) begin
      divide_pair(div_op_e'($urandom_range(0, 7)), random_width_value(1'b0),
                  random_width_value(1'b0), div_op_e'($urandom_range(0, 7)),
                  random_width_value(1'b0), random_width_value(1'b0), n % 5 - 2);
    end
  endtask

  // CSR accesses on FX0 against the small GCT responder
  task automatic test_system(int count);
    for (int n = 0; n < count; n++) begin
      issue_t         issue;
      sys_op_e        op;
      logic    [31:0] imm;
      op = sys_op_e'($urandom_range(0, 5));
      imm = {15'b0, 5'($urandom_range(0, 3)), ($urandom_range(0, 5) == 0), 1'($urandom_range(0, 1)), 6'b0,
             4'($urandom)};
      issue = make_op(FU_SYS, op, $urandom_range(0, 3) != 0, random_source(), 1'b0, '0, imm, 1'b1,
                      alloc_preg());
      expect_op(issue, 1'b1);
      isu_fx_issue[0] = issue;
      step();
      #2;
      if (!fxu_gct_sys.valid || fxu_gct_sys.op !== op || fxu_gct_sys.csr !== imm[11:0]
          || fxu_gct_sys.gct !== issue.rop.gct || fxu_gct_sys.slot !== issue.rop.slot
          || fxu_gct_sys.rs1_zero !== (op inside {SYS_CSRRWI, SYS_CSRRSI, SYS_CSRRCI}
                                       ? (imm[16:12] == 0) : !issue.rop.uop.src1_valid)
          || fxu_gct_sys.operand !== (op inside {SYS_CSRRWI, SYS_CSRRSI, SYS_CSRRCI}
                                      ? xlen_t'(imm[16:12]) : source_value(
              issue, 1
          ))) begin
        fail($sformatf("system request %p", fxu_gct_sys));
      end
      idle(2);
    end
    drain("system");
  endtask

  // Ops that carry a fetch or decode fault finish with it and write nothing
  task automatic test_carried_faults(int count);
    for (int n = 0; n < count; n++) begin
      issue_t     issue;
      exc_cause_e cause;
      int         i;
      cause = ($urandom_range(0, 1) == 1) ? EXC_ILLEGAL : EXC_INSTR_PAGE;
      issue = make_op(
          ($urandom_range(
              0, 1
          ) == 1) ? FU_NONE : FU_ALU,
          ALU_ADD,
          1'b1,
          random_source(),
          1'b0,
          '0,
          $urandom,
          1'b1,
          alloc_preg()
      );
      issue.rop.uop.exc = '{valid: 1'b1, cause: cause};
      issue.rop.uop.exc_tval_hi = 1'($urandom_range(0, 1));
      i = tag_index(issue.rop.gct, issue.rop.slot);
      scoreboard[i] = '{expect_finish: 1'b1, exc: issue.rop.uop.exc, default: '0};
      isu_fx_issue[n%2] = issue;
      step();
      step();
      #2;
      if (cause == EXC_INSTR_PAGE) begin
        if (u_dut.wb_q[n%2].tval !== op_pc(issue) + (issue.rop.uop.exc_tval_hi ? 2 : 0)) begin
          fail($sformatf("fetch fault tval %h", u_dut.wb_q[n%2].tval));
        end
      end else if (fxu_gct_finish[n%2].tval !== xlen_t'(issue.rop.uop.imm)) begin
        fail($sformatf("decode fault tval %h", fxu_gct_finish[n%2].tval));
      end
      if (u_dut.wb_q[n%2].write) begin
        fail("faulting op writes its destination");
      end
    end
    drain("carried faults");
  endtask

  // Reset with a divide, a multiply and ALU ops in flight, then an op in the
  // first cycle after reset
  task automatic test_reset_in_traffic();
    issue_t issue;
    preg_t  dst;
    issue = make_op(FU_DIV, DIV_DIV, 1'b1, random_source(), 1'b1, random_source(), '0, 1'b1,
                    alloc_preg());
    expect_op(issue, 1'b0);
    isu_fx_issue[0] = issue;
    step();
    idle(3);
    issue = make_op(FU_MUL, MUL_MULH, 1'b1, random_source(), 1'b1, random_source(), '0, 1'b1,
                    alloc_preg());
    expect_op(issue, 1'b0);
    isu_fx_issue[0] = issue;
    issue = make_op(FU_BR, BR_BEQ, 1'b1, 7'd1, 1'b1, 7'd1, 32'd64, 1'b0, '0);
    issue.pred_taken = 1'b0;
    expect_op(issue, 1'b0);
    isu_fx_issue[1] = issue;
    step();
    rst_n = 1'b0;
    idle(3);
    rst_n = 1'b1;
    dst   = alloc_preg();
    issue = make_op(FU_ALU, ALU_XOR, 1'b1, random_source(), 1'b1, random_source(), '0, 1'b1, dst);
    expect_op(issue, 1'b1);
    isu_fx_issue[0] = issue;
    step();
    idle(40);
    if (fxu_redirect.valid || u_dut.div_busy) fail("state left over from before the reset");
    drain("reset in traffic");
  endtask

  // A flush removes everything in flight, a kill removes the op in RF
  task automatic test_flush_and_kill();
    issue_t issue;
    for (int p = 0; p < NUM_FX_PIPES; p++) begin
      issue = make_op(FU_ALU, ALU_ADD, 1'b1, random_source(), 1'b0, '0, 32'd1, 1'b1, alloc_preg());
      expect_op(issue, 1'b0);
      isu_fx_issue[p] = issue;
      isu_fx_kill[p]  = 1'b1;
      step();
      idle(4);
    end
    issue = make_op(FU_MUL, MUL_MUL, 1'b1, random_source(), 1'b1, random_source(), '0, 1'b1,
                    alloc_preg());
    expect_op(issue, 1'b0);
    isu_fx_issue[0] = issue;
    step();
    issue = make_op(FU_ALU, ALU_ADD, 1'b1, random_source(), 1'b0, '0, 32'd1, 1'b1, alloc_preg());
    expect_op(issue, 1'b0);
    isu_fx_issue[1] = issue;
    isu_fx_kill[1]  = 1'b1;
    step();
    gct_flush.valid = 1'b1;
    step();
    drain("flush and kill");
  endtask

  // ==========================================================================
  // MAIN
  // ==========================================================================
  initial begin
    $display("seed %0d", $get_initial_random_seed());
    rst_n         = 1'b0;
    errors        = 0;
    finishes      = 0;
    next_gct      = '0;
    next_slot     = '0;
    next_preg     = preg_t'(FIRST_PREG);
    resolves_seen = 0;
    cycle         = 0;
    wakeup_cycle  = -100;
    sys_requests  = 0;
    divides_checked = 0;
    divide_results_checked = 0;
    for (int n = 0; n <= 32; n++) digit_counts[n] = 0;
    for (int i = 0; i < TAGS; i++) scoreboard[i] = '{default: '0};
    for (int i = 0; i < CSR_ENTRIES; i++) begin
      model_csr[i]     = {$urandom, $urandom};
      responder_csr[i] = model_csr[i];
    end
    model_reg[0] = '0;
    step();
    idle(3);
    rst_n = 1'b1;
    step();

    for (int g = 0; g < GCT_DEPTH; g++) begin
      map_rename.valid    = 1'b1;
      map_rename.gct.idx  = GCT_IDX_W'(g);
      map_rename.start_pc = {32'b0, $urandom} & ~64'd1;
      model_pc[g]         = map_rename.start_pc;
      step();
    end
    for (int r = 1; r < NUM_PREG_INT; r++) begin
      load_register(preg_t'(r), random_value());
    end

    test_alu_random(400);
    test_dependent_chain(300);
    test_late_bypass(100);
    test_operand_ports(100);
    test_store_data(20);
    test_branches();
    test_double_mispredict(10);
    test_multiply(400);
    test_divide(300);
    test_divide_examples();
    test_divide_corners();
    test_divide_no_destination();
    test_divide_widths();
    test_divide_dropped();
    test_divide_back_to_back(100);
    test_system(60);
    test_carried_faults(20);
    test_flush_and_kill();
    test_reset_in_traffic();

    if (sys_requests == 0) fail("no system request reached the responder");
    for (int n = 0; n <= 32; n++) begin
      if (digit_counts[n] == 0) fail($sformatf("no divide of %0d digits was checked", n));
    end
    $display("finishes checked: %0d, resolves: %0d, redirects: %0d", finishes, resolves_seen,
             redirects_seen.size());
    $display("divides checked: %0d for latency, %0d of them for their result", divides_checked,
             divide_results_checked);
    $display("cycles: %0d", cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

endmodule

// Hypervisor traps, returns, interrupts and CSR checks of the completion table against a model.
module tb_gct_hyp;

  import enc_pkg::*;
  import enc_gct_hyp_model_pkg::*;

  localparam int unsigned WATCHDOG = 4_000_000;
  localparam int unsigned RANDOM_CASES = 300;
  localparam int unsigned MAX_REPORTS = 200;
  localparam vaddr_t      BASE_PC = 64'h8000_1000;
  localparam vaddr_t      RETURN_PC = 64'h8000_3F40;
  localparam vaddr_t      FAULT_PC = 64'h8000_2200;
  localparam vaddr_t      M_VECTOR = 64'h8000_4000;
  localparam vaddr_t      S_VECTOR = 64'h8000_6000;
  localparam vaddr_t      VS_VECTOR = 64'h8000_8000;
  localparam xlen_t       BIT = 64'h1;
  localparam xlen_t       ALL_ONES = '1;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                       clk;
  logic                       rst_n;
  logic                       irq_m_ext;
  logic                       irq_s_ext;
  logic                       irq_m_timer;
  logic                       irq_m_soft;
  logic                       irq_s_timer;
  logic                       irq_s_soft;
  vaddr_t                     head_pc;
  logic [63:0]                time_value;
  disp_group_t                dispatch;
  ren_group_t                 rename;
  logic [GCT_IDX_W-1:0]       free;
  logic                       empty;
  gct_tag_t                   tail;
  gct_tag_t                   head;
  finish_t [NUM_FX_PIPES-1:0] fx_finish;
  finish_t [NUM_LS_PIPES-1:0] ls_finish;
  finish_t                    fp_finish;
  redirect_t                  redirect;
  order_flush_t               order;
  sys_req_t                   sys_req;
  sys_resp_t                  sys_resp;
  csr_bus_t                   mmu_csr;
  sfence_t                    sfence;
  logic                       sfence_done;
  logic                       fence_i;
  logic                       fence_i_done;
  hyp_trap_t                  fetch_htrap;
  complete_t                  complete;
  flush_t                     flush;
  csr_state_t                 csr;

  enc_gct u_dut (
    .clk_i                  (clk),
    .rst_ni                 (rst_n),
    .boot_addr_i            (64'h8000_0000),
    .hart_id_i              (64'd3),
    .irq_m_ext_i            (irq_m_ext),
    .irq_s_ext_i            (irq_s_ext),
    .irq_m_timer_i          (irq_m_timer),
    .irq_m_soft_i           (irq_m_soft),
    .irq_s_timer_i          (irq_s_timer),
    .irq_s_soft_i           (irq_s_soft),
    .time_i                 (time_value),
    .idu_dispatch_i         (dispatch),
    .map_rename_i           (rename),
    .gct_idu_free_o         (free),
    .gct_idu_empty_o        (empty),
    .gct_map_tail_o         (tail),
    .gct_head_o             (head),
    .fxu_gct_head_pc_i      (head_pc),
    .fxu_gct_finish_i       (fx_finish),
    .lsu_gct_finish_i       (ls_finish),
    .fpu_gct_finish_i       (fp_finish),
    .fxu_redirect_i         (redirect),
    .lsu_gct_order_i        (order),
    .lsu_gct_sq_empty_i     (1'b1),
    .lsu_gct_side_effect_i  (1'b0),
    .fxu_gct_sys_i          (sys_req),
    .gct_fxu_sys_o          (sys_resp),
    .gct_mmu_csr_o          (mmu_csr),
    .mmu_gct_csr_rdata_i    ('0),
    .gct_mmu_sfence_o       (sfence),
    .mmu_gct_sfence_done_i  (sfence_done),
    .gct_ifu_fence_i_o      (fence_i),
    .ifu_gct_fence_i_done_i (fence_i_done),
    .dcu_gct_bus_err_i      ('0),
    .ifu_gct_fetch_htrap_i  (fetch_htrap),
    .gct_complete_o         (complete),
    .gct_flush_o            (flush),
    .gct_csr_o              (csr)
  );

  // PC table of the FXU, written at rename, and the group lengths
  vaddr_t     pc_table[GCT_DEPTH];
  logic [3:0] length_table[GCT_DEPTH];

  always @(posedge clk) begin
    if (rename.valid) begin
      pc_table[rename.gct.idx]     <= rename.start_pc;
      length_table[rename.gct.idx] <= rename.length;
    end
  end

  assign head_pc = pc_table[head.idx];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // MMU and IFU answer their fences a few cycles later
  logic [2:0] sfence_delay;

  always @(posedge clk) begin
    sfence_delay <= {sfence_delay[1:0], sfence.valid};
    fence_i_done <= fence_i && !fence_i_done;
  end

  assign sfence_done = sfence_delay[2];

  // ==========================================================================
  // MONITOR
  // ==========================================================================
  flush_t    flushes[$];
  complete_t completions[$];
  sfence_t   fences[$];
  vaddr_t    resume_pc;  // pc an interrupt taken now reports
  int     errors;
  int     checks;
  int     cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && complete.valid) begin
      completions.push_back(complete);
      resume_pc <= complete.start_pc + length_table[complete.gct.idx];
    end
    if (rst_n && sfence.valid) fences.push_back(sfence);
    if (rst_n && flush.valid) begin
      flushes.push_back(flush);
      resume_pc <= flush.pc;
    end
  end

  task automatic fail(string what);
    errors++;
    if (errors <= MAX_REPORTS) $error("cycle %0d: %s", cycle, what);
  endtask

  // Checks and failures of each group of tests
  int group_checks;
  int group_errors;

  task automatic group_done(string name);
    $display("%s: %0d checks, %0d failed", name, checks - group_checks, errors - group_errors);
    group_checks = checks;
    group_errors = errors;
  endtask

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endtask

  // ==========================================================================
  // MODEL
  // ==========================================================================
  gct_hyp_model model;

  function automatic string mode_name(priv_e priv, bit virt);
    if (priv == PRIV_M) return "M";
    if (priv == PRIV_S) return virt ? "VS" : "HS";
    return virt ? "VU" : "U";
  endfunction

  function automatic xlen_t random64();
    return {$urandom, $urandom};
  endfunction

  // ==========================================================================
  // DRIVERS
  // ==========================================================================
  task automatic idle();
    dispatch  = '0;
    rename    = '0;
    fx_finish = '0;
    ls_finish = '0;
    fp_finish = '0;
    redirect  = '0;
    order     = '0;
    sys_req   = '0;
  endtask

  task automatic tick(int n = 1);
    repeat (n) @(negedge clk);
    idle();
  endtask

  function automatic uop_t alu(int dst, int offset);
    uop_t u;
    u           = '0;
    u.valid     = 1'b1;
    u.fu        = FU_ALU;
    u.first     = 1'b1;
    u.dst_valid = (dst != 0);
    u.dst.idx   = 5'(dst);
    u.pc_offset = 4'(offset);
    return u;
  endfunction

  // Dispatch in G2 and rename in D3
  task automatic send_group(disp_group_t g, output gct_tag_t tag);
    @(negedge clk);
    idle();
    tag      = tail;
    dispatch = g;
    @(negedge clk);
    idle();
    rename          = '0;
    rename.valid    = 1'b1;
    rename.gct      = tag;
    rename.br       = g.br;
    rename.start_pc = g.start_pc;
    rename.length   = g.length;
    for (int k = 0; k < SLOTS; k++) begin
      rename.uop[k].uop   = g.uop[k];
      rename.uop[k].pdst  = PREG_W'(g.uop[k].dst_valid ? 40 + k : 0);
      rename.uop[k].bq_id = '{side: 1'b1, idx: 3'd4};
    end
    @(negedge clk);
    idle();
  endtask

  function automatic disp_group_t single_group(fu_e fu, vaddr_t pc);
    disp_group_t g;
    g          = '0;
    g.valid    = 1'b1;
    g.start_pc = pc;
    g.length   = 4'd4;
    g.uop[0]   = alu(7, 0);
    g.uop[0].fu = fu;
    return g;
  endfunction

  function automatic disp_group_t sys_group(sys_op_e op, logic [11:0] address, int rs1, vaddr_t pc);
    disp_group_t g;
    g                    = single_group(FU_SYS, pc);
    g.serial             = 1'b1;
    g.uop[0].dst.idx     = 5'd5;
    g.uop[0].op          = OP_W'(op);
    g.uop[0].at_head     = 1'b1;
    g.uop[0].imm         = {15'b0, 5'(rs1), address};
    g.uop[0].src1_valid  = (rs1 != 0);
    g.uop[0].src1.idx    = 5'(rs1);
    return g;
  endfunction

  // Instruction bits of csrrs x5, csr, xN, which the trap reports
  function automatic xlen_t csrrs_bits(logic [11:0] address, int rs1);
    return xlen_t'({address, 5'(rs1), 3'd2, 5'd5, 7'h73});
  endfunction

  task automatic wait_head(gct_tag_t tag);
    int guard;
    guard = 0;
    while (head != tag && guard < 100) begin
      @(negedge clk);
      guard++;
    end
    if (head != tag) fail("group never reached the head");
  endtask

  // One system op at the head, answered in its EX
  task automatic system_op(sys_op_e op, logic [11:0] address, xlen_t operand, int rs1,
                           output xlen_t rdata, output bit illegal, output bit virt_instr,
                           input vaddr_t pc);
    gct_tag_t tag;
    send_group(sys_group(op, address, rs1, pc), tag);
    wait_head(tag);
    sys_req.valid    = 1'b1;
    sys_req.gct      = tag;
    sys_req.op       = op;
    sys_req.csr      = address;
    sys_req.operand  = operand;
    sys_req.rs1_zero = (rs1 == 0);
    sys_req.rs2_zero = 1'b1;
    #1;
    rdata      = sys_resp.rdata;
    illegal    = sys_resp.illegal;
    virt_instr = sys_resp.illegal && sys_resp.virt_instr;
    @(negedge clk);
    idle();
    fx_finish[0]           = '0;
    fx_finish[0].valid     = 1'b1;
    fx_finish[0].gct       = tag;
    fx_finish[0].exc.valid = illegal;
    fx_finish[0].exc.cause = virt_instr ? EXC_VIRTUAL_INSTR : EXC_ILLEGAL;
    tick(6);
  endtask

  // Waits for the table to drain, which covers the fence handshake of some writes
  task automatic settle();
    int guard;
    guard = 0;
    while (!empty && guard < 60) begin
      @(negedge clk);
      guard++;
    end
    tick(2);
  endtask

  // ==========================================================================
  // FLUSHES AND MODE
  // ==========================================================================
  task automatic next_flush(output flush_t f, output bit found, input int timeout = 40);
    int guard;
    guard = 0;
    while (flushes.size() == 0 && guard < timeout) begin
      @(negedge clk);
      guard++;
    end
    found = flushes.size() != 0;
    if (found) f = flushes.pop_front();
  endtask

  task automatic expect_flush(flush_kind_e kind, vaddr_t pc, string what);
    flush_t f;
    bit     found;
    next_flush(f, found);
    checks++;
    if (!found) fail($sformatf("%s: no %s flush to %h", what, kind.name(), pc));
    else if (f.kind != kind || f.pc != pc)
      fail($sformatf("%s: flush %s to %h, expected %s to %h", what, f.kind.name(), f.pc,
                     kind.name(), pc));
  endtask

  task automatic expect_no_flush(string what);
    checks++;
    if (flushes.size() != 0) begin
      fail($sformatf("%s: unexpected %s flush to %h", what, flushes[0].kind.name(),
                     flushes[0].pc));
    end
    flushes.delete();
  endtask

  // Mode and translation state sent to the other units
  task automatic check_mode(string what);
    string seen;
    string expected;
    seen     = $sformatf("%s ls %s/%0d", mode_name(csr.priv, csr.virt), csr.ls_priv.name(),
                         csr.ls_virt);
    expected = $sformatf("%s ls %s/%0d", mode_name(model.priv, model.virt),
                         model.ls_priv().name(), model.ls_virt());
    check(seen == expected, $sformatf("%s: mode %s, expected %s", what, seen, expected));
    check({csr.spvp, csr.hu, csr.vtvm, csr.vtw, csr.vtsr} ==
          {model.hstatus[HST_SPVP], model.hstatus[HST_HU], model.hstatus[HST_VTVM],
           model.hstatus[HST_VTW], model.hstatus[HST_VTSR]},
          $sformatf("%s: hstatus fields of the CSR state", what));
    check({csr.tvm, csr.tw, csr.tsr, csr.sum, csr.mxr} ==
          {model.mstatus[ST_TVM], model.mstatus[ST_TW], model.mstatus[ST_TSR],
           model.mstatus[ST_SUM], model.mstatus[ST_MXR]},
          $sformatf("%s: mstatus fields of the CSR state", what));
    check({csr.vs_sum, csr.vs_mxr} == {model.vsstatus[ST_SUM], model.vsstatus[ST_MXR]},
          $sformatf("%s: vsstatus fields of the CSR state", what));
    check({csr.fs, csr.vs_fs} == {model.mstatus[ST_FS+:2], model.vsstatus[ST_FS+:2]},
          $sformatf("%s: FS fields of the CSR state", what));
    check({csr.satp_mode, csr.satp_asid, csr.satp_ppn} == model.satp,
          $sformatf("%s: satp of the CSR state", what));
    check({csr.vsatp_mode, csr.vsatp_asid, csr.vsatp_ppn} == model.vsatp,
          $sformatf("%s: vsatp of the CSR state", what));
    check({csr.hgatp_mode, csr.hgatp_vmid, csr.hgatp_ppn} ==
          {model.hgatp[63:60], model.hgatp[57:44], model.hgatp[43:0]},
          $sformatf("%s: hgatp of the CSR state", what));
  endtask

  // ==========================================================================
  // CSR ACCESS
  // ==========================================================================
  // A CSR write ends with a refetch, after the fence of a mode change to or from Bare
  task automatic expect_write_end(vaddr_t next_pc, bit fence, string what);
    flush_t f;
    checks++;
    if (flushes.size() != 1) begin
      fail($sformatf("%s: %0d flushes after the write, expected one refetch", what,
                     flushes.size()));
    end else begin
      f = flushes[0];
      if (f.kind != FLUSH_REFETCH || f.pc != next_pc)
        fail($sformatf("%s: flush %s to %h after the write", what, f.kind.name(), f.pc));
    end
    flushes.delete();
    checks++;
    if (fences.size() != int'(fence)) begin
      fail($sformatf("%s: %0d fences, expected %0d", what, fences.size(), fence));
    end else if (fence && (fences[0].kind != SFENCE_GSTAGE || fences[0].has_vmid)) begin
      fail($sformatf("%s: fence %s has_vmid %0d, expected a G-stage fence of every VMID", what,
                     fences[0].kind.name(), fences[0].has_vmid));
    end
    fences.delete();
  endtask

  // Setup write in M, mirrored in the model
  task automatic m_write(logic [11:0] address, xlen_t value);
    xlen_t old;
    bit    illegal;
    bit    virt_instr;
    bit    fence;
    if (model.priv != PRIV_M) fail($sformatf("setup write of csr %03h outside M", address));
    system_op(SYS_CSRRW, address, value, 6, old, illegal, virt_instr, BASE_PC);
    check(!illegal, $sformatf("write of csr %03h in M illegal", address));
    fence = model.bare_change(address, value);
    model.write_csr(address, value);
    settle();
    expect_write_end(BASE_PC + 64'd4, fence, $sformatf("write of csr %03h in M", address));
  endtask

  // Read in the current mode, checked against the model where it holds the value
  task automatic check_csr(logic [11:0] address, string what);
    xlen_t value;
    xlen_t expected;
    xlen_t mask;
    bit    illegal;
    bit    virt_instr;
    system_op(SYS_CSRRS, address, '0, 0, value, illegal, virt_instr, BASE_PC + 64'h40);
    check(!illegal, $sformatf("%s: read of csr %03h in %s illegal", what, address,
                              mode_name(model.priv, model.virt)));
    expected = model.read_csr(address, mask);
    check((value & mask) == (expected & mask),
          $sformatf("%s: csr %03h = %h, expected %h (bits %h)", what, address, value, expected,
                    mask));
    flushes.delete();
  endtask

  // Every trap register and status, read in M
  task automatic check_trap_state(string what);
    logic [11:0] addresses[$] = '{
      CSR_MSTATUS, CSR_MCAUSE, CSR_MEPC, CSR_MTVAL, CSR_MTVAL2, CSR_MTINST,
      CSR_HSTATUS, CSR_SCAUSE, CSR_SEPC, CSR_STVAL, CSR_HTVAL, CSR_HTINST,
      CSR_VSSTATUS, CSR_VSCAUSE, CSR_VSEPC, CSR_VSTVAL
    };
    if (model.priv != PRIV_M) begin
      fail($sformatf("%s: trap state read outside M", what));
      return;
    end
    foreach (addresses[i]) check_csr(addresses[i], what);
  endtask

  // ==========================================================================
  // MODE CHANGES
  // ==========================================================================
  // MRET from M to RETURN_PC. An interrupt taken at once stays in the flush queue.
  task automatic mret_to(priv_e priv, bit virt, string what);
    xlen_t status;
    xlen_t value;
    bit    illegal;
    bit    virt_instr;
    status              = model.mstatus;
    status[ST_MPP+:2]   = priv;
    status[ST_MPV]      = virt;
    m_write(CSR_MSTATUS, status);
    m_write(CSR_MEPC, RETURN_PC);
    system_op(SYS_MRET, '0, '0, 0, value, illegal, virt_instr, BASE_PC + 64'h80);
    check(!illegal, $sformatf("%s: MRET illegal", what));
    expect_flush(FLUSH_XRET, model.mret(), $sformatf("%s: MRET", what));
  endtask

  task automatic enter_mode(priv_e priv, bit virt, string what);
    mret_to(priv, virt, what);
    tick(2);
    check_mode($sformatf("%s: entry", what));
  endtask

  // Back to M through ECALL, which no test here delegates while it uses this
  task automatic ecall_to_machine(string what);
    xlen_t  value;
    bit     illegal;
    bit     virt_instr;
    level_e level;
    vaddr_t vector;
    int unsigned code;
    if (model.priv == PRIV_M) return;
    code = model.exception_code_of_ecall();
    system_op(SYS_ECALL, '0, '0, 0, value, illegal, virt_instr, BASE_PC + 64'hC0);
    vector = model.take_exception(code, BASE_PC + 64'hC0, '0, 1'b0, '0, 1'b0, level);
    check(level == LEVEL_M, $sformatf("%s: ECALL home delegated", what));
    expect_flush(FLUSH_TRAP, vector, $sformatf("%s: ECALL to M", what));
    tick(2);
  endtask

  // Back to M through MSI, which goes to M whatever medeleg holds
  task automatic msi_to_machine(string what);
    level_e      level;
    int unsigned code;
    vaddr_t      vector;
    if (model.priv == PRIV_M) return;
    irq_m_soft       = 1'b1;
    model.irq_m_soft = 1'b1;
    if (!model.select_interrupt(level, code) || level != LEVEL_M) begin
      fail($sformatf("%s: MSI not enabled", what));
    end
    vector = model.take_interrupt(level, code, resume_pc);
    expect_flush(FLUSH_TRAP, vector, $sformatf("%s: MSI to M", what));
    irq_m_soft       = 1'b0;
    model.irq_m_soft = 1'b0;
    tick(3);
    check_mode($sformatf("%s: MSI to M", what));
  endtask

  // ==========================================================================
  // EXCEPTIONS
  // ==========================================================================
  typedef enum int {
    KIND_DECODE,
    KIND_FETCH,
    KIND_LOAD,
    KIND_STORE,
    KIND_ECALL,
    KIND_EBREAK
  } kind_e;

  function automatic kind_e kind_of(int unsigned cause);
    case (cause)
      EXC_INSTR_ACCESS, EXC_INSTR_PAGE, EXC_INSTR_GUEST_PAGE: return KIND_FETCH;
      EXC_BREAKPOINT: return KIND_EBREAK;
      EXC_LOAD_MISALIGNED, EXC_LOAD_ACCESS, EXC_LOAD_PAGE, EXC_LOAD_GUEST_PAGE: return KIND_LOAD;
      EXC_STORE_MISALIGNED, EXC_STORE_ACCESS, EXC_STORE_PAGE, EXC_STORE_GUEST_PAGE:
      return KIND_STORE;
      EXC_ECALL_U, EXC_ECALL_S, EXC_ECALL_VS, EXC_ECALL_M: return KIND_ECALL;
      default: return KIND_DECODE;
    endcase
  endfunction

  // Causes each mode can raise
  function automatic bit cause_occurs(int unsigned cause, priv_e priv, bit virt);
    case (cause)
      EXC_ECALL_U: return priv == PRIV_U;
      EXC_ECALL_S: return priv == PRIV_S && !virt;
      EXC_ECALL_VS: return priv == PRIV_S && virt;
      EXC_ECALL_M: return priv == PRIV_M;
      EXC_INSTR_PAGE: return priv != PRIV_M;
      EXC_INSTR_GUEST_PAGE, EXC_VIRTUAL_INSTR: return virt;
      EXC_INSTR_ACCESS, EXC_ILLEGAL, EXC_BREAKPOINT, EXC_LOAD_MISALIGNED, EXC_LOAD_ACCESS,
      EXC_STORE_MISALIGNED, EXC_STORE_ACCESS, EXC_LOAD_PAGE, EXC_STORE_PAGE,
      EXC_LOAD_GUEST_PAGE, EXC_STORE_GUEST_PAGE:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Raises the cause at pc and checks the trap's flush and mode
  task automatic raise_exception(int unsigned cause, vaddr_t pc, string what, bit follow = 1'b0);
    gct_tag_t    tag;
    disp_group_t g;
    finish_t     f;
    xlen_t       tval;
    bit          gva;
    xlen_t       gpa_shift;
    bit          pte_read;
    xlen_t       value;
    bit          illegal;
    bit          virt_instr;
    level_e      level;
    vaddr_t      vector;
    kind_e       kind;

    kind      = kind_of(cause);
    gpa_shift = '0;
    pte_read  = 1'b0;
    if (guest_page_fault(cause)) begin
      gpa_shift = random64() & 64'h0000_FFFF_FFFF_FFFF;
      pte_read  = 1'($urandom);
    end

    case (kind)
      KIND_ECALL: begin
        system_op(SYS_ECALL, '0, '0, 0, value, illegal, virt_instr, pc);
        tval = '0;
        gva  = 1'b0;
      end
      KIND_EBREAK: begin
        system_op(SYS_EBREAK, '0, '0, 0, value, illegal, virt_instr, pc);
        tval = pc;
        gva  = model.virt;
      end
      KIND_DECODE, KIND_FETCH: begin
        g                  = single_group(FU_NONE, pc);
        g.uop[0].exc.valid = 1'b1;
        g.uop[0].exc.cause = exc_cause_e'(cause);
        g.uop[0].imm       = $urandom;
        if (kind == KIND_FETCH) begin
          // A fault on the second half of a straddling instruction reports that half
          g.uop[0].exc_tval_hi = 1'($urandom);
          tval = g.uop[0].exc_tval_hi ? pc + 64'd2 : pc;
          gva  = model.virt;
          fetch_htrap = '{gva: gva, pte_read: pte_read, gpa_shift: gpa_shift};
        end else begin
          tval = xlen_t'(g.uop[0].imm);
          gva  = 1'b0;
        end
        send_group(g, tag);
        tick(3);
      end
      default: begin
        // A V=0 mode meets a guest address only through HLV, HLVX, HSV or MPRV
        tval = random64();
        gva  = model.virt || guest_page_fault(cause) || 1'($urandom);
        send_group(single_group(kind == KIND_LOAD ? FU_LD : FU_STA, pc), tag);
        f           = '0;
        f.valid     = 1'b1;
        f.gct       = tag;
        f.exc.valid = 1'b1;
        f.exc.cause = exc_cause_e'(cause);
        f.tval      = tval;
        f.htrap     = '{gva: gva, pte_read: pte_read, gpa_shift: gpa_shift};
        ls_finish[$urandom_range(0, 1)] = f;
        tick(4);
      end
    endcase

    vector = model.take_exception(cause, pc, tval, gva, gpa_shift, pte_read, level);
    expect_flush(FLUSH_TRAP, vector, $sformatf("%s: trap to %s", what, level.name()));
    if (follow) begin
      follow_interrupts(vector, what);
    end else begin
      tick(2);
      check_mode($sformatf("%s: after the trap", what));
    end
  endtask

  // Random interrupt stacks and previous-mode bits ahead of a trap
  task automatic scramble_stacks();
    xlen_t status;
    status                  = model.hstatus;
    status[HST_SPV]         = 1'($urandom);
    status[HST_SPVP]        = 1'($urandom);
    status[HST_HU]          = 1'($urandom);
    m_write(CSR_HSTATUS, status);
    status                  = model.vsstatus;
    status[ST_SIE]          = 1'($urandom);
    status[ST_SPIE]         = 1'($urandom);
    status[ST_SPP]          = 1'($urandom);
    m_write(CSR_VSSTATUS, status);
    status                  = model.mstatus;
    status[ST_SIE]          = 1'($urandom);
    status[ST_SPIE]         = 1'($urandom);
    status[ST_SPP]          = 1'($urandom);
    status[ST_MPIE]         = 1'($urandom);
    m_write(CSR_MSTATUS, status);
  endtask

  // One exception from one mode with the given delegation
  task automatic exception_case(int unsigned cause, priv_e priv, bit virt, xlen_t medeleg_value,
                                xlen_t hedeleg_value);
    string what;
    what = $sformatf("cause %0d from %s, medeleg %h, hedeleg %h", cause, mode_name(priv, virt),
                     medeleg_value, hedeleg_value);
    m_write(CSR_MEDELEG, medeleg_value);
    m_write(CSR_HEDELEG, hedeleg_value);
    scramble_stacks();

    // Exceptions ignore the vectored mode
    m_write(CSR_MTVEC, M_VECTOR | 64'($urandom_range(0, 1)));
    m_write(CSR_STVEC, S_VECTOR | 64'($urandom_range(0, 1)));
    m_write(CSR_VSTVEC, VS_VECTOR | 64'($urandom_range(0, 1)));
    enter_mode(priv, virt, what);
    raise_exception(cause, FAULT_PC + 64'(4 * $urandom_range(0, 60)), what);
    msi_to_machine(what);
    check_trap_state(what);
  endtask

  function automatic xlen_t with_bit(xlen_t value, int unsigned position, bit set);
    value[position] = set;
    return value;
  endfunction

  // Every cause from every mode that raises it, with its delegation bits set and clear
  task automatic test_exception_matrix();
    typedef struct {
      int unsigned cause;
      priv_e       priv;
      bit          virt;
      bit          medeleg_bit;
      bit          hedeleg_bit;
    } exc_case_t;
    exc_case_t cases[$];
    xlen_t     medeleg_value;
    xlen_t     hedeleg_value;
    priv_e     privs[5] = '{PRIV_M, PRIV_S, PRIV_U, PRIV_S, PRIV_U};
    bit        virts[5] = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b1};
    for (int unsigned cause = 0; cause < 24; cause++) begin
      for (int m = 0; m < 5; m++) begin
        if (!cause_occurs(cause, privs[m], virts[m])) continue;
        for (int d = 0; d < 4; d++) cases.push_back('{cause, privs[m], virts[m], d[0], d[1]});
      end
    end
    cases.shuffle();
    $display("exception matrix: %0d cases", cases.size());
    m_write(CSR_MIE, BIT << IRQ_MSI);
    foreach (cases[i]) begin
      medeleg_value = with_bit(cases[i].medeleg_bit ? ALL_ONES : '0, cases[i].cause,
                               cases[i].medeleg_bit);
      hedeleg_value = with_bit(cases[i].hedeleg_bit ? ALL_ONES : '0, cases[i].cause,
                               cases[i].hedeleg_bit);
      exception_case(cases[i].cause, cases[i].priv, cases[i].virt, medeleg_value, hedeleg_value);
    end
  endtask

  task automatic test_exception_random();
    int unsigned cause;
    int          m;
    priv_e       privs[5] = '{PRIV_M, PRIV_S, PRIV_U, PRIV_S, PRIV_U};
    bit          virts[5] = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b1};
    m_write(CSR_MIE, BIT << IRQ_MSI);
    for (int i = 0; i < RANDOM_CASES; i++) begin
      do begin
        cause = $urandom_range(0, 23);
        m     = $urandom_range(0, 4);
      end while (!cause_occurs(cause, privs[m], virts[m]));
      exception_case(cause, privs[m], virts[m], random64(), random64());
    end
  endtask

  // ==========================================================================
  // EXCEPTION RECORD AND ROUTING OF CSR VERDICTS
  // ==========================================================================
  function automatic finish_t load_fault(gct_tag_t tag, exc_cause_e cause, xlen_t tval,
                                         hyp_trap_t htrap);
    finish_t f;
    f           = '0;
    f.valid     = 1'b1;
    f.gct       = tag;
    f.exc.valid = 1'b1;
    f.exc.cause = cause;
    f.tval      = tval;
    f.htrap     = htrap;
    return f;
  endfunction

  function automatic hyp_trap_t random_htrap();
    return '{gva: 1'b1, pte_read: 1'($urandom), gpa_shift: random64() & 64'h0000_FFFF_FFFF_FFFF};
  endfunction

  // Two one-access groups fault in either order, or only the younger one does.
  // The trap takes the values of the oldest fault.
  task automatic record_case(int arrival, string what);
    gct_tag_t  tags[2];
    finish_t   older;
    finish_t   younger;
    hyp_trap_t htraps[2];
    xlen_t     tvals[2];
    level_e    level;
    vaddr_t    vector;
    vaddr_t    pcs[2];
    what = $sformatf("%s in %s", what, mode_name(model.priv, model.virt));
    pcs[0] = BASE_PC + 64'h340;
    pcs[1] = BASE_PC + 64'h344;
    foreach (htraps[i]) begin
      htraps[i] = random_htrap();
      tvals[i]  = random64();
    end
    send_group(single_group(FU_LD, pcs[0]), tags[0]);
    send_group(single_group(FU_STA, pcs[1]), tags[1]);
    older   = load_fault(tags[0], EXC_LOAD_GUEST_PAGE, tvals[0], htraps[0]);
    younger = load_fault(tags[1], EXC_STORE_GUEST_PAGE, tvals[1], htraps[1]);
    case (arrival)
      0: begin
        ls_finish[1] = younger;
        tick();
        ls_finish[0] = older;
        tick(4);
      end
      1: begin
        ls_finish[0] = younger;
        ls_finish[1] = older;
        tick(4);
      end
      2: begin
        ls_finish[0] = older;
        tick();
        ls_finish[1] = younger;
        tick(4);
      end
      default: begin
        ls_finish[1] = younger;
        tick();
        older.exc    = '0;
        ls_finish[0] = older;
        tick(4);
      end
    endcase
    if (arrival == 3) begin
      vector = model.take_exception(EXC_STORE_GUEST_PAGE, pcs[1], tvals[1], 1'b1,
                                    htraps[1].gpa_shift, htraps[1].pte_read, level);
    end else begin
      vector = model.take_exception(EXC_LOAD_GUEST_PAGE, pcs[0], tvals[0], 1'b1,
                                    htraps[0].gpa_shift, htraps[0].pte_read, level);
    end
    expect_flush(FLUSH_TRAP, vector, what);
    tick(2);
    check_mode(what);
    msi_to_machine(what);
    check_trap_state(what);
  endtask

  // A guest fault in a larger group is replayed alone and keeps its own values
  task automatic scalar_case(string what);
    gct_tag_t    tag;
    disp_group_t g;
    hyp_trap_t   htrap;
    xlen_t       tval;
    level_e      level;
    vaddr_t      vector;
    vaddr_t      pc;
    pc    = BASE_PC + 64'h380;
    htrap = random_htrap();
    tval  = random64();
    g     = single_group(FU_ALU, pc);
    g.length        = 4'd12;
    g.uop[1]        = alu(8, 4);
    g.uop[1].fu     = FU_LD;
    g.uop[2]        = alu(9, 8);
    send_group(g, tag);
    ls_finish[0] = load_fault(tag, EXC_LOAD_GUEST_PAGE, random64(), random_htrap());
    ls_finish[0].slot = 2'd1;
    tick(4);
    expect_flush(FLUSH_SCALAR, pc, $sformatf("%s: scalar flush", what));

    send_group(single_group(FU_ALU, pc), tag);
    fx_finish[0]       = '0;
    fx_finish[0].valid = 1'b1;
    fx_finish[0].gct   = tag;
    tick(3);
    send_group(single_group(FU_LD, pc + 64'd4), tag);
    ls_finish[1] = load_fault(tag, EXC_LOAD_GUEST_PAGE, tval, htrap);
    tick(4);
    vector = model.take_exception(EXC_LOAD_GUEST_PAGE, pc + 64'd4, tval, 1'b1, htrap.gpa_shift,
                                  htrap.pte_read, level);
    expect_flush(FLUSH_TRAP, vector, what);
    tick(2);
    check_mode(what);
    msi_to_machine(what);
    check_trap_state(what);
  endtask

  task automatic test_exception_record();
    priv_e privs[5] = '{PRIV_M, PRIV_S, PRIV_U, PRIV_S, PRIV_U};
    bit    virts[5] = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b1};
    m_write(CSR_MIE, BIT << IRQ_MSI);
    for (int m = 0; m < 5; m++) begin
      for (int arrival = 0; arrival < 4; arrival++) begin
        m_write(CSR_MEDELEG, random64());
        m_write(CSR_HEDELEG, random64());
        enter_mode(privs[m], virts[m], "exception record");
        record_case(arrival, $sformatf("fault order %0d", arrival));
      end
      m_write(CSR_MEDELEG, random64());
      m_write(CSR_HEDELEG, random64());
      enter_mode(privs[m], virts[m], "scalar replay");
      scalar_case("guest fault in a group of three");
    end
    m_write(CSR_MEDELEG, '0);
    m_write(CSR_HEDELEG, '0);
  endtask

  // Illegal and virtual CSR verdicts at the head follow medeleg and hedeleg
  task automatic test_csr_routing();
    xlen_t       value;
    bit          illegal;
    bit          virt_instr;
    level_e      level;
    vaddr_t      vector;
    vaddr_t      pc;
    logic [11:0] addresses[3] = '{CSR_MSTATUS, CSR_HSTATUS, CSR_SSTATUS};
    priv_e       privs[2] = '{PRIV_S, PRIV_U};
    string       what;
    pc = BASE_PC + 64'h3C0;
    m_write(CSR_MIE, BIT << IRQ_MSI);
    for (int m = 0; m < 2; m++) begin
      foreach (addresses[a]) begin
        for (int combo = 0; combo < 8; combo++) begin
          what = $sformatf("csr %03h from %s, medeleg 2/22 %0d%0d, hedeleg 2 %0d", addresses[a],
                           mode_name(privs[m], 1'b1), combo[0], combo[1], combo[2]);
          m_write(CSR_MEDELEG, with_bit(with_bit(random64(), EXC_ILLEGAL, combo[0]),
                                        EXC_VIRTUAL_INSTR, combo[1]));
          m_write(CSR_HEDELEG, with_bit(random64(), EXC_ILLEGAL, combo[2]));
          enter_mode(privs[m], 1'b1, what);
          if (model.csr_access(addresses[a], 1'b0) == ACCESS_OK) begin
            msi_to_machine(what);
            continue;
          end
          system_op(SYS_CSRRS, addresses[a], '0, 0, value, illegal, virt_instr, pc);
          check(illegal && virt_instr == (model.csr_access(addresses[a], 1'b0) == ACCESS_VIRTUAL),
                $sformatf("%s: verdict illegal %0d virtual %0d", what, illegal, virt_instr));
          vector = model.take_exception(virt_instr ? EXC_VIRTUAL_INSTR : EXC_ILLEGAL, pc,
                                        csrrs_bits(addresses[a], 0), 1'b0, '0, 1'b0, level);
          expect_flush(FLUSH_TRAP, vector, what);
          tick(2);
          check_mode(what);
          msi_to_machine(what);
          check_trap_state(what);
        end
      end
    end
    m_write(CSR_MEDELEG, '0);
    m_write(CSR_HEDELEG, '0);
  endtask

  // ==========================================================================
  // INTERRUPTS
  // ==========================================================================
  localparam int unsigned SOURCES[9] = '{
    IRQ_MEI, IRQ_MSI, IRQ_MTI, IRQ_SEI, IRQ_SSI, IRQ_STI, IRQ_VSEI, IRQ_VSSI, IRQ_VSTI
  };

  // Input lines of the M and S sources. The VS sources come from hvip.
  task automatic set_lines(xlen_t sources);
    irq_m_ext         = sources[IRQ_MEI];
    irq_m_soft        = sources[IRQ_MSI];
    irq_m_timer       = sources[IRQ_MTI];
    irq_s_ext         = sources[IRQ_SEI];
    irq_s_soft        = sources[IRQ_SSI];
    irq_s_timer       = sources[IRQ_STI];
    model.irq_m_ext   = irq_m_ext;
    model.irq_m_soft  = irq_m_soft;
    model.irq_m_timer = irq_m_timer;
    model.irq_s_ext   = irq_s_ext;
    model.irq_s_soft  = irq_s_soft;
    model.irq_s_timer = irq_s_timer;
  endtask

  // Each trap can enable the next, so the chain is followed to its end
  task automatic follow_interrupts(vaddr_t epc, string what);
    level_e      level;
    int unsigned code;
    vaddr_t      vector;
    int          taken;
    taken = 0;
    while (taken < 4 && model.select_interrupt(level, code)) begin
      vector = model.take_interrupt(level, code, epc);
      expect_flush(FLUSH_TRAP, vector, $sformatf("%s: interrupt %0d to %s", what, code,
                                                 level.name()));
      epc = vector;
      taken++;
    end
    tick(20);
    expect_no_flush($sformatf("%s: after %0d interrupts", what, taken));
    check_mode(what);
  endtask

  task automatic interrupt_case(xlen_t sources, priv_e priv, bit virt, xlen_t mideleg_value,
                                xlen_t hideleg_value, xlen_t mie_value, bit m_enable,
                                bit s_enable, bit vs_enable);
    string what;
    xlen_t status;
    what = $sformatf("sources %h in %s, mideleg %h, hideleg %h, mie %h, enables %0d%0d%0d",
                     sources, mode_name(priv, virt), mideleg_value, hideleg_value, mie_value,
                     m_enable, s_enable, vs_enable);

    m_write(CSR_MEDELEG, '0);
    m_write(CSR_MIDELEG, mideleg_value);
    m_write(CSR_HIDELEG, hideleg_value);
    m_write(CSR_MIE, mie_value);
    m_write(CSR_HVIP, sources & IRQ_VS_BITS);
    status          = model.vsstatus;
    status[ST_SIE]  = vs_enable;
    status[ST_SPIE] = 1'($urandom);
    status[ST_SPP]  = 1'($urandom);
    m_write(CSR_VSSTATUS, status);
    status          = model.mstatus;
    status[ST_SIE]  = s_enable;
    status[ST_MPIE] = m_enable;
    status[ST_SPIE] = 1'($urandom);
    status[ST_SPP]  = 1'($urandom);
    m_write(CSR_MSTATUS, status);
    set_lines(sources);
    tick(3);
    expect_no_flush($sformatf("%s: interrupt in M with MIE clear", what));

    mret_to(priv, virt, what);
    follow_interrupts(RETURN_PC, what);

    ecall_to_machine(what);
    check_csr(CSR_MIP, what);
    set_lines('0);
    tick(3);
    if (model.mstatus[ST_MIE]) m_write(CSR_MSTATUS, with_bit(model.mstatus, ST_MIE, 1'b0));
    m_write(CSR_HVIP, '0);
    check_trap_state(what);
  endtask

  // Each source alone in each mode, with delegation and enables set and clear
  task automatic test_interrupt_matrix();
    priv_e privs[5] = '{PRIV_M, PRIV_S, PRIV_U, PRIV_S, PRIV_U};
    bit    virts[5] = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b1};
    m_write(CSR_MTVEC, M_VECTOR | 64'h1);
    m_write(CSR_STVEC, S_VECTOR | 64'h1);
    m_write(CSR_VSTVEC, VS_VECTOR | 64'h1);
    foreach (SOURCES[s]) begin
      for (int m = 0; m < 5; m++) begin
        for (int combo = 0; combo < 16; combo++) begin
          interrupt_case(BIT << SOURCES[s], privs[m], virts[m], combo[0] ? ALL_ONES : '0,
                         combo[1] ? ALL_ONES : '0, combo[2] ? BIT << SOURCES[s] : '0, combo[3],
                         combo[3], combo[3]);
        end
      end
    end
  endtask

  task automatic test_interrupt_random();
    priv_e privs[5] = '{PRIV_M, PRIV_S, PRIV_U, PRIV_S, PRIV_U};
    bit    virts[5] = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b1};
    xlen_t sources;
    int    m;
    for (int i = 0; i < RANDOM_CASES; i++) begin
      sources = '0;
      while (sources == '0) begin
        foreach (SOURCES[s]) sources[SOURCES[s]] = ($urandom_range(0, 2) == 0);
      end
      m = $urandom_range(0, 4);
      m_write(CSR_MTVEC, M_VECTOR | 64'($urandom_range(0, 1)));
      m_write(CSR_STVEC, S_VECTOR | 64'($urandom_range(0, 1)));
      m_write(CSR_VSTVEC, VS_VECTOR | 64'($urandom_range(0, 1)));
      interrupt_case(sources, privs[m], virts[m], random64(), random64(), random64(),
                     1'($urandom), 1'($urandom), 1'($urandom));
    end
    m_write(CSR_MTVEC, M_VECTOR);
    m_write(CSR_STVEC, S_VECTOR);
    m_write(CSR_VSTVEC, VS_VECTOR);
  endtask

  // ==========================================================================
  // CSR ACCESS FROM EACH MODE
  // ==========================================================================
  // One read or write attempt from a mode, then back to M
  task automatic csr_case(priv_e priv, bit virt, logic [11:0] address, bit write, string what);
    xlen_t   value;
    xlen_t   expected;
    xlen_t   mask;
    bit      illegal;
    bit      virt_instr;
    access_e access;
    level_e  level;
    vaddr_t  vector;
    vaddr_t  pc;
    int      rs1;
    string   seen;
    string   wanted;

    what = $sformatf("%s of csr %03h in %s (%s)", write ? "write" : "read", address,
                     mode_name(priv, virt), what);
    enter_mode(priv, virt, what);
    access = model.csr_access(address, write);
    rs1    = write ? 6 : 0;
    pc     = BASE_PC + 64'h100;

    // A write sets no bit, so a legal one leaves the value alone
    system_op(SYS_CSRRS, address, '0, rs1, value, illegal, virt_instr, pc);
    seen   = illegal ? (virt_instr ? "virtual" : "illegal") : "legal";
    wanted = access == ACCESS_OK ? "legal" : (access == ACCESS_VIRTUAL ? "virtual" : "illegal");
    check(seen == wanted, $sformatf("%s: %s, expected %s", what, seen, wanted));

    if (illegal) begin
      vector = model.take_exception(virt_instr ? EXC_VIRTUAL_INSTR : EXC_ILLEGAL, pc,
                                    csrrs_bits(address, rs1), 1'b0, '0, 1'b0, level);
      expect_flush(FLUSH_TRAP, vector, what);
      tick(2);
      check_mode(what);
      check_csr(CSR_MCAUSE, what);
      check_csr(CSR_MTVAL, what);
      check_csr(CSR_MEPC, what);
    end else begin
      expected = model.read_csr(address, mask);
      check((value & mask) == (expected & mask),
            $sformatf("%s: value %h, expected %h", what, value, expected));
      if (write && address inside {CSR_FFLAGS, CSR_FRM, CSR_FCSR}) model.fp_dirty();
      settle();
      flushes.delete();
      check(fences.size() == 0, $sformatf("%s: fence after a write of the same value", what));
      fences.delete();
      ecall_to_machine(what);
    end
  endtask

  task automatic csr_both(priv_e priv, bit virt, logic [11:0] address, string what);
    csr_case(priv, virt, address, 1'b0, what);
    csr_case(priv, virt, address, 1'b1, what);
  endtask

  // Each address class from each mode
  task automatic test_csr_classes();
    logic [11:0] addresses[$] = '{
      CSR_FFLAGS, CSR_FCSR, CSR_CYCLE, CSR_TIME, CSR_INSTRET,
      CSR_SSTATUS, CSR_SIE, CSR_STVEC, CSR_SCOUNTEREN, CSR_SENVCFG, CSR_SSCRATCH, CSR_SEPC,
      CSR_SCAUSE, CSR_STVAL, CSR_SIP, CSR_SATP, 12'h1FF,
      CSR_VSSTATUS, CSR_VSIE, CSR_VSTVEC, CSR_VSSCRATCH, CSR_VSEPC, CSR_VSCAUSE, CSR_VSTVAL,
      CSR_VSIP, CSR_VSATP, 12'h2FF,
      CSR_HSTATUS, CSR_HEDELEG, CSR_HIDELEG, CSR_HIE, CSR_HTIMEDELTA, CSR_HCOUNTEREN,
      CSR_HGEIE, CSR_HENVCFG, CSR_HTVAL, CSR_HIP, CSR_HVIP, CSR_HTINST, CSR_HGATP, CSR_HGEIP,
      12'h6FF,
      CSR_MSTATUS, CSR_MISA, CSR_MEDELEG, CSR_MIDELEG, CSR_MIE, CSR_MTVEC, CSR_MCOUNTEREN,
      CSR_MENVCFG, CSR_MCOUNTINHIBIT, CSR_MSCRATCH, CSR_MEPC, CSR_MCAUSE, CSR_MTVAL, CSR_MIP,
      CSR_MTINST, CSR_MTVAL2, CSR_PMPCFG0, CSR_PMPADDR0, CSR_MCYCLE, CSR_MINSTRET,
      CSR_MDISPCTL, CSR_MBUSERR, CSR_MVENDORID, CSR_MHARTID, 12'h3FF
    };
    priv_e privs[5] = '{PRIV_M, PRIV_S, PRIV_U, PRIV_S, PRIV_U};
    bit    virts[5] = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b1};

    // Distinct values where HS and VS registers share an address
    m_write(CSR_MEDELEG, '0);
    m_write(CSR_MIDELEG, '0);
    m_write(CSR_HIDELEG, '0);
    m_write(CSR_MIE, '0);
    m_write(CSR_MSCRATCH, 64'h1111_0000_0000_1111);
    m_write(CSR_SSCRATCH, 64'h2222_0000_0000_2222);
    m_write(CSR_VSSCRATCH, 64'h3333_0000_0000_3333);
    m_write(CSR_VSATP, 64'h8000_0000_0004_2000);
    m_write(CSR_HTIMEDELTA, 64'h0000_0100_0000_0000);
    m_write(CSR_MCOUNTEREN, 64'h7);
    m_write(CSR_HCOUNTEREN, 64'h7);
    m_write(CSR_SCOUNTEREN, 64'h7);
    m_write(CSR_MSTATUS, with_bit(model.mstatus, ST_FS, 1'b1));
    m_write(CSR_VSSTATUS, with_bit(model.vsstatus, ST_FS, 1'b1));
    for (int m = 0; m < 5; m++) begin
      foreach (addresses[i]) csr_both(privs[m], virts[m], addresses[i], "class");
    end
  endtask

  // satp and hgatp under TVM and VTVM
  task automatic test_csr_tvm();
    priv_e privs[5] = '{PRIV_M, PRIV_S, PRIV_U, PRIV_S, PRIV_U};
    bit    virts[5] = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b1};
    for (int combo = 0; combo < 4; combo++) begin
      m_write(CSR_MSTATUS, with_bit(model.mstatus, ST_TVM, combo[0]));
      m_write(CSR_HSTATUS, with_bit(model.hstatus, HST_VTVM, combo[1]));
      for (int m = 0; m < 5; m++) begin
        csr_both(privs[m], virts[m], CSR_SATP, $sformatf("TVM %0d VTVM %0d", combo[0], combo[1]));
        csr_case(privs[m], virts[m], CSR_HGATP, 1'b0,
                 $sformatf("TVM %0d VTVM %0d", combo[0], combo[1]));
      end
    end
    m_write(CSR_MSTATUS, with_bit(model.mstatus, ST_TVM, 1'b0));
    m_write(CSR_HSTATUS, with_bit(model.hstatus, HST_VTVM, 1'b0));
  endtask

  // Counter enables of M, HS and VS, each on and off, for every counter
  task automatic test_csr_counters();
    priv_e privs[5] = '{PRIV_M, PRIV_S, PRIV_U, PRIV_S, PRIV_U};
    bit    virts[5] = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b1};
    for (int combo = 0; combo < 8; combo++) begin
      m_write(CSR_MCOUNTEREN, combo[0] ? 64'h7 : 64'h0);
      m_write(CSR_HCOUNTEREN, combo[1] ? 64'h7 : 64'h0);
      m_write(CSR_SCOUNTEREN, combo[2] ? 64'h7 : 64'h0);
      for (int m = 0; m < 5; m++) begin
        for (int counter = 0; counter < 3; counter++) begin
          csr_case(privs[m], virts[m], CSR_CYCLE + 12'(counter), 1'b0,
                   $sformatf("counter enables m %0d h %0d s %0d", combo[0], combo[1], combo[2]));
        end
      end
    end

    // One enable bit at a time
    for (int counter = 0; counter < 3; counter++) begin
      m_write(CSR_MCOUNTEREN, 64'h7);
      m_write(CSR_HCOUNTEREN, 64'h7 ^ (BIT << counter));
      m_write(CSR_SCOUNTEREN, 64'h7);
      for (int other = 0; other < 3; other++) begin
        csr_case(PRIV_S, 1'b1, CSR_CYCLE + 12'(other), 1'b0, "hcounteren with one bit clear");
        csr_case(PRIV_U, 1'b1, CSR_CYCLE + 12'(other), 1'b0, "hcounteren with one bit clear");
      end
    end
    m_write(CSR_HCOUNTEREN, 64'h7);
  endtask

  // FP CSRs in V=1 need both FS fields on
  task automatic test_csr_fp();
    priv_e privs[5] = '{PRIV_M, PRIV_S, PRIV_U, PRIV_S, PRIV_U};
    bit    virts[5] = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b1};
    xlen_t status;
    for (int combo = 0; combo < 4; combo++) begin
      status = model.mstatus;
      status[ST_FS+:2] = combo[0] ? 2'b01 : 2'b00;
      m_write(CSR_MSTATUS, status);
      status = model.vsstatus;
      status[ST_FS+:2] = combo[1] ? 2'b01 : 2'b00;
      m_write(CSR_VSSTATUS, status);
      for (int m = 0; m < 5; m++) begin
        csr_case(privs[m], virts[m], CSR_FFLAGS, 1'b0,
                 $sformatf("FS %0d vsstatus.FS %0d", combo[0], combo[1]));
      end
    end
  endtask

  // ==========================================================================
  // RETURNS AND PREVIOUS-MODE BITS
  // ==========================================================================
  // MPRV picks the privilege of loads and stores, and MPV only below M
  task automatic test_mprv();
    priv_e privs[3] = '{PRIV_U, PRIV_S, PRIV_M};
    xlen_t status;
    for (int p = 0; p < 3; p++) begin
      for (int combo = 0; combo < 4; combo++) begin
        status             = model.mstatus;
        status[ST_MPP+:2]  = privs[p];
        status[ST_MPV]     = combo[0];
        status[ST_MPRV]    = combo[1];
        m_write(CSR_MSTATUS, status);
        tick(2);
        check_mode($sformatf("MPRV %0d MPP %s MPV %0d", combo[1], privs[p].name(), combo[0]));
      end
    end

    // MRET below M clears MPRV, to M it keeps it and ignores MPV
    for (int p = 0; p < 3; p++) begin
      for (int v = 0; v < 2; v++) begin
        m_write(CSR_MSTATUS, with_bit(model.mstatus, ST_MPRV, 1'b1));
        enter_mode(privs[p], v[0], $sformatf("MRET with MPRV to MPP %s MPV %0d",
                                             privs[p].name(), v));
        ecall_to_machine("MRET with MPRV");
        check_csr(CSR_MSTATUS, "MRET with MPRV");
      end
    end
    m_write(CSR_MSTATUS, with_bit(model.mstatus, ST_MPRV, 1'b0));
  endtask

  task automatic sret_case(priv_e from, bit from_virt, bit spv, bit spp, string what);
    xlen_t  value;
    bit     illegal;
    bit     virt_instr;
    vaddr_t target;
    what = $sformatf("SRET from %s with SPV %0d SPP %0d (%s)", mode_name(from, from_virt), spv,
                     spp, what);
    m_write(CSR_HSTATUS, with_bit(model.hstatus, HST_SPV, spv));
    m_write(CSR_MSTATUS, with_bit(model.mstatus, ST_SPP, spp));
    m_write(CSR_VSSTATUS, with_bit(model.vsstatus, ST_SPP, spp));
    m_write(CSR_SEPC, 64'h8000_5100);
    m_write(CSR_VSEPC, 64'h8000_5200);
    if (from != PRIV_M) enter_mode(from, from_virt, what);
    system_op(SYS_SRET, '0, '0, 0, value, illegal, virt_instr, BASE_PC + 64'h140);
    check(!illegal, $sformatf("%s: illegal", what));
    target = model.sret();
    expect_flush(FLUSH_XRET, target, what);
    tick(2);
    check_mode(what);
    ecall_to_machine(what);
    check_trap_state(what);
  endtask

  task automatic test_returns();
    priv_e privs[3] = '{PRIV_U, PRIV_S, PRIV_M};
    m_write(CSR_MEDELEG, '0);

    // MRET with MPV: V follows MPV only when MPP is not M
    for (int p = 0; p < 3; p++) begin
      for (int v = 0; v < 2; v++) begin
        enter_mode(privs[p], v[0], $sformatf("MRET to MPP %s MPV %0d", privs[p].name(), v));
        ecall_to_machine("MRET");
        check_csr(CSR_MSTATUS, $sformatf("MRET to MPP %s MPV %0d", privs[p].name(), v));
      end
    end

    // SRET from HS follows SPV and clears it, and from VS it stays in V=1
    for (int combo = 0; combo < 4; combo++) begin
      sret_case(PRIV_S, 1'b0, combo[0], combo[1], "HS");
      sret_case(PRIV_S, 1'b1, combo[0], combo[1], "VS");
      sret_case(PRIV_M, 1'b0, combo[0], combo[1], "M");
    end
  endtask

  // SPVP records the previous privilege only for traps from V=1
  task automatic spvp_step(sys_op_e op, string what);
    xlen_t  value;
    bit     illegal;
    bit     virt_instr;
    level_e level;
    vaddr_t vector;
    int unsigned code;
    vaddr_t pc;
    pc = BASE_PC + 64'h180;
    if (op == SYS_ECALL) begin
      code = model.exception_code_of_ecall();
      system_op(SYS_ECALL, '0, '0, 0, value, illegal, virt_instr, pc);
      vector = model.take_exception(code, pc, '0, 1'b0, '0, 1'b0, level);
      expect_flush(FLUSH_TRAP, vector, what);
    end else begin
      system_op(SYS_SRET, '0, '0, 0, value, illegal, virt_instr, pc);
      check(!illegal, $sformatf("%s: illegal", what));
      expect_flush(FLUSH_XRET, model.sret(), what);
    end
    tick(2);
    check_mode(what);
  endtask

  // Write in HS or VS, mirrored in the model
  task automatic hs_write(logic [11:0] address, xlen_t value, string what);
    xlen_t old;
    bit    illegal;
    bit    virt_instr;
    bit    fence;
    system_op(SYS_CSRRW, address, value, 6, old, illegal, virt_instr, BASE_PC + 64'h1C0);
    check(!illegal, $sformatf("%s: write of csr %03h in %s illegal", what, address,
                              mode_name(model.priv, model.virt)));
    fence = model.bare_change(address, value);
    model.write_csr(address, value);
    settle();
    expect_write_end(BASE_PC + 64'h1C4, fence, what);
  endtask

  task automatic test_spvp();
    m_write(CSR_MEDELEG, with_bit(with_bit(with_bit('0, EXC_ECALL_U, 1'b1), EXC_ECALL_S, 1'b1),
                                  EXC_ECALL_VS, 1'b1));
    m_write(CSR_HEDELEG, '0);
    m_write(CSR_STVEC, S_VECTOR);
    m_write(CSR_HSTATUS, with_bit(model.hstatus, HST_SPVP, 1'b1));

    // Traps from VU, then from VS
    enter_mode(PRIV_U, 1'b1, "SPVP");
    spvp_step(SYS_ECALL, "ECALL from VU to HS");
    check_csr(CSR_HSTATUS, "SPVP after a trap from VU");
    hs_write(CSR_SSTATUS, with_bit(model.mstatus, ST_SPP, 1'b1), "SPVP");
    spvp_step(SYS_SRET, "SRET from HS to VS");
    spvp_step(SYS_ECALL, "ECALL from VS to HS");
    check_csr(CSR_HSTATUS, "SPVP after a trap from VS");

    // Traps from U and HS leave it alone
    hs_write(CSR_HSTATUS, with_bit(model.hstatus, HST_SPV, 1'b0), "SPVP");
    hs_write(CSR_SSTATUS, with_bit(model.mstatus, ST_SPP, 1'b0), "SPVP");
    spvp_step(SYS_SRET, "SRET from HS to U");
    spvp_step(SYS_ECALL, "ECALL from U to HS");
    check_csr(CSR_HSTATUS, "SPVP after a trap from U");
    spvp_step(SYS_ECALL, "ECALL from HS to HS");
    check_csr(CSR_HSTATUS, "SPVP after a trap from HS");

    // Again from VU with SPVP set
    hs_write(CSR_HSTATUS, with_bit(model.hstatus, HST_SPV, 1'b1), "SPVP");
    hs_write(CSR_SSTATUS, with_bit(model.mstatus, ST_SPP, 1'b0), "SPVP");
    spvp_step(SYS_SRET, "SRET from HS to VU");
    spvp_step(SYS_ECALL, "second ECALL from VU to HS");
    check_csr(CSR_HSTATUS, "SPVP after a second trap from VU");
    msi_to_machine("SPVP");
    check_trap_state("SPVP");
    m_write(CSR_MEDELEG, '0);
  endtask

  // ==========================================================================
  // INTERRUPTS ENABLED BY A WRITE OR A RETURN
  // ==========================================================================
  // A write that enables a pending interrupt lets it in after the write's refetch
  task automatic write_and_follow(logic [11:0] address, xlen_t value, string what);
    xlen_t       old;
    bit          illegal;
    bit          virt_instr;
    vaddr_t      pc;
    flush_t      f;
    bit          found;
    level_e      level;
    int unsigned code;
    pc = BASE_PC + 64'h2C0;
    system_op(SYS_CSRRW, address, value, 6, old, illegal, virt_instr, pc);
    check(!illegal, $sformatf("%s: write of csr %03h illegal", what, address));
    model.write_csr(address, value);

    // The refetch may give way to the trap, which restarts at the same pc
    next_flush(f, found);
    if (found && !(f.kind == FLUSH_REFETCH && f.pc == pc + 64'd4)) flushes.push_front(f);
    check(found && (f.kind == FLUSH_REFETCH || model.select_interrupt(level, code)),
          $sformatf("%s: no refetch after the write", what));
    follow_interrupts(pc + 64'd4, what);
  endtask

  task automatic sret_and_follow(string what);
    xlen_t  value;
    bit     illegal;
    bit     virt_instr;
    vaddr_t target;
    system_op(SYS_SRET, '0, '0, 0, value, illegal, virt_instr, BASE_PC + 64'h300);
    check(!illegal, $sformatf("%s: SRET illegal", what));
    target = model.sret();
    expect_flush(FLUSH_XRET, target, $sformatf("%s: SRET", what));
    follow_interrupts(target, what);
  endtask

  // Setup in M for one case, entry to the mode, and nothing taken on the way
  task automatic enable_setup(xlen_t hideleg_value, xlen_t mie_value, xlen_t hvip_value,
                              bit s_enable, bit vs_enable, priv_e priv, bit virt, string what);
    m_write(CSR_MEDELEG, '0);
    m_write(CSR_MIDELEG, '0);
    m_write(CSR_HIDELEG, hideleg_value);
    m_write(CSR_MIE, mie_value);
    m_write(CSR_HVIP, hvip_value);
    m_write(CSR_VSSTATUS, with_bit(model.vsstatus, ST_SIE, vs_enable));
    m_write(CSR_MSTATUS, with_bit(model.mstatus, ST_SIE, s_enable));
    mret_to(priv, virt, what);
    follow_interrupts(RETURN_PC, $sformatf("%s: entry", what));
  endtask

  task automatic enable_done(string what);
    ecall_to_machine(what);
    m_write(CSR_HVIP, '0);
    m_write(CSR_MIE, BIT << IRQ_MSI);
    check_trap_state(what);
  endtask

  task automatic test_enable_by_write();
    string what;
    m_write(CSR_VSTVEC, VS_VECTOR | 64'h1);

    what = "VS sets sstatus.SIE with VSSI pending";
    enable_setup(IRQ_VS_BITS, BIT << IRQ_VSSI, BIT << IRQ_VSSI, 1'b0, 1'b0, PRIV_S, 1'b1, what);
    write_and_follow(CSR_SSTATUS, with_bit(model.vsstatus, ST_SIE, 1'b1), what);
    enable_done(what);

    what = "VS sets sie.STIE with VSTI pending";
    enable_setup(IRQ_VS_BITS, '0, BIT << IRQ_VSTI, 1'b0, 1'b1, PRIV_S, 1'b1, what);
    write_and_follow(CSR_SIE, BIT << IRQ_STI, what);
    enable_done(what);

    what = "VS sets sip.SSIP";
    enable_setup(IRQ_VS_BITS, BIT << IRQ_VSSI, '0, 1'b0, 1'b1, PRIV_S, 1'b1, what);
    write_and_follow(CSR_SIP, BIT << IRQ_SSI, what);
    enable_done(what);

    what = "HS raises hvip.VSTIP, then SRET to VS";
    m_write(CSR_HSTATUS, with_bit(model.hstatus, HST_SPV, 1'b1));
    m_write(CSR_SEPC, 64'h8000_5300);
    m_write(CSR_MSTATUS, with_bit(model.mstatus, ST_SPP, 1'b1));
    enable_setup(IRQ_VS_BITS, BIT << IRQ_VSTI, '0, 1'b0, 1'b1, PRIV_S, 1'b0, what);
    write_and_follow(CSR_HVIP, BIT << IRQ_VSTI, what);
    sret_and_follow(what);
    enable_done(what);

    what = "HS clears hideleg with VSEI pending";
    enable_setup(IRQ_VS_BITS, BIT << IRQ_VSEI, BIT << IRQ_VSEI, 1'b1, 1'b1, PRIV_S, 1'b0, what);
    write_and_follow(CSR_HIDELEG, '0, what);
    enable_done(what);

    what = "HS sets hie.VSSIE with VSSI pending and not delegated";
    enable_setup('0, '0, BIT << IRQ_VSSI, 1'b0, 1'b1, PRIV_U, 1'b1, what);
    ecall_to_machine(what);
    enable_setup('0, '0, BIT << IRQ_VSSI, 1'b1, 1'b1, PRIV_S, 1'b0, what);
    write_and_follow(CSR_HIE, BIT << IRQ_VSSI, what);
    enable_done(what);

    m_write(CSR_VSTVEC, VS_VECTOR);
  endtask

  // ==========================================================================
  // RANDOM WALK
  // ==========================================================================
  // Traps, returns, enable writes and interrupt lines in random order across
  // the five modes, without going back to M between them
  function automatic xlen_t random_status(logic [11:0] address);
    xlen_t value;
    case (model.target(address))
      CSR_MSTATUS: begin
        value              = model.mstatus;
        value[ST_SIE]      = 1'($urandom);
        value[ST_SPIE]     = 1'($urandom);
        value[ST_SPP]      = 1'($urandom);
        value[ST_MPIE]     = 1'($urandom);
        value[ST_MIE]      = ($urandom_range(0, 3) == 0);
        value[ST_MPV]      = 1'($urandom);
        value[ST_MPP+:2]   = ($urandom_range(0, 2) == 0) ? PRIV_M : 2'($urandom_range(0, 1));
      end
      CSR_SSTATUS: begin
        value              = model.mstatus;
        value[ST_SIE]      = 1'($urandom);
        value[ST_SPIE]     = 1'($urandom);
        value[ST_SPP]      = 1'($urandom);
      end
      CSR_VSSTATUS: begin
        value              = model.vsstatus;
        value[ST_SIE]      = 1'($urandom);
        value[ST_SPIE]     = 1'($urandom);
        value[ST_SPP]      = 1'($urandom);
      end
      CSR_HSTATUS: begin
        value              = model.hstatus;
        value[HST_SPV]     = 1'($urandom);
        value[HST_SPVP]    = 1'($urandom);
        value[HST_HU]      = 1'($urandom);
      end
      CSR_MIE: value = random64() | (BIT << IRQ_MSI);
      CSR_MTVEC: value = M_VECTOR | 64'($urandom_range(0, 1));
      CSR_STVEC: value = (model.virt ? VS_VECTOR : S_VECTOR) | 64'($urandom_range(0, 1));
      CSR_VSTVEC: value = VS_VECTOR | 64'($urandom_range(0, 1));
      default: value = random64();
    endcase
    return value;
  endfunction

  task automatic walk_step(int step);
    logic [11:0] m_csrs[$] = '{
      CSR_MSTATUS, CSR_MEDELEG, CSR_HEDELEG, CSR_MIDELEG, CSR_HIDELEG, CSR_MIE, CSR_HVIP,
      CSR_HSTATUS, CSR_VSSTATUS, CSR_MTVEC, CSR_STVEC, CSR_VSTVEC
    };
    logic [11:0] hs_csrs[$] = '{
      CSR_SSTATUS, CSR_SIE, CSR_SIP, CSR_HSTATUS, CSR_HEDELEG, CSR_HIDELEG, CSR_HIE, CSR_HVIP,
      CSR_HIP, CSR_VSSTATUS, CSR_VSIE, CSR_VSIP, CSR_STVEC, CSR_VSTVEC
    };
    logic [11:0] vs_csrs[$] = '{CSR_SSTATUS, CSR_SIE, CSR_SIP, CSR_STVEC};
    logic [11:0] address;
    xlen_t       value;
    xlen_t       lines;
    int unsigned cause;
    int          action;
    string       what;
    vaddr_t      epc;
    xlen_t       status;
    bit          illegal;
    bit          virt_instr;

    action = $urandom_range(0, 9);
    what   = $sformatf("walk step %0d in %s", step, mode_name(model.priv, model.virt));
    if (action < 3) begin
      do cause = $urandom_range(0, 23);
      while (!cause_occurs(cause, model.priv, model.virt));
      raise_exception(cause, FAULT_PC + 64'(4 * $urandom_range(0, 60)),
                      $sformatf("%s: cause %0d", what, cause), 1'b1);
    end else if (action < 5) begin
      if (model.priv == PRIV_M && $urandom_range(0, 1) == 0) begin
        status = random_status(CSR_MSTATUS);
        status[ST_MIE] = model.mstatus[ST_MIE];
        write_and_follow(CSR_MSTATUS, status, $sformatf("%s: mstatus", what));
        system_op(SYS_MRET, '0, '0, 0, value, illegal, virt_instr, BASE_PC + 64'h480);
        check(!illegal, $sformatf("%s: MRET illegal", what));
        epc = model.mret();
        expect_flush(FLUSH_XRET, epc, $sformatf("%s: MRET", what));
        follow_interrupts(epc, $sformatf("%s: MRET", what));
      end else if (model.priv != PRIV_U) begin
        sret_and_follow($sformatf("%s: SRET", what));
      end
    end else if (action < 8) begin
      if (model.priv == PRIV_M) address = m_csrs[$urandom_range(0, m_csrs.size() - 1)];
      else if (model.priv == PRIV_S && !model.virt)
        address = hs_csrs[$urandom_range(0, hs_csrs.size() - 1)];
      else if (model.priv == PRIV_S) address = vs_csrs[$urandom_range(0, vs_csrs.size() - 1)];
      else return;
      write_and_follow(address, random_status(address),
                       $sformatf("%s: write of csr %03h", what, address));
    end else begin
      lines = random64() & (IRQ_M_BITS | IRQ_S_BITS) & ~(BIT << IRQ_MSI);
      set_lines(lines);
      tick();
      follow_interrupts(resume_pc, $sformatf("%s: lines %h", what, lines));
    end
  endtask

  task automatic test_random_walk();
    m_write(CSR_MIE, BIT << IRQ_MSI);
    for (int step = 0; step < 4 * RANDOM_CASES; step++) begin
      walk_step(step);
      if (step % 25 == 24) begin
        set_lines('0);
        tick(3);
        follow_interrupts(resume_pc, "walk: lines down");
        msi_to_machine("walk");
        check_trap_state($sformatf("walk step %0d", step));
        check_csr(CSR_MIP, "walk");
        check_csr(CSR_MIE, "walk");
        check_csr(CSR_MIDELEG, "walk");
        check_csr(CSR_HIDELEG, "walk");
        check_csr(CSR_HVIP, "walk");
      end
    end
    set_lines('0);
    tick(3);
    follow_interrupts(resume_pc, "walk: lines down");
    msi_to_machine("walk end");
    m_write(CSR_MSTATUS, with_bit(model.mstatus, ST_MIE, 1'b0));
    m_write(CSR_MIE, BIT << IRQ_MSI);
    m_write(CSR_MIP, '0);
    m_write(CSR_HVIP, '0);
    m_write(CSR_MEDELEG, '0);
    m_write(CSR_HEDELEG, '0);
    m_write(CSR_MIDELEG, '0);
    m_write(CSR_HIDELEG, '0);
    m_write(CSR_MTVEC, M_VECTOR);
    m_write(CSR_STVEC, S_VECTOR);
    m_write(CSR_VSTVEC, VS_VECTOR);
  endtask

  // ==========================================================================
  // SET AND CLEAR BESIDE THE INPUT LINES
  // ==========================================================================
  // A CSRRS or CSRRC of a pending view takes only the written bits, so a
  // line high at the time is not left behind once it falls. No interrupt is
  // enabled, so none is taken.
  task automatic set_clear_step(sys_op_e op, logic [11:0] address, xlen_t lines, string what);
    xlen_t value;
    xlen_t expected;
    xlen_t mask;
    xlen_t operand;
    xlen_t written;
    bit    illegal;
    bit    virt_instr;
    int    rs1;
    what = $sformatf("%s: %s of csr %03h in %s with lines %h", what, op.name(), address,
                     mode_name(model.priv, model.virt), lines);
    set_lines(lines);
    tick(3);
    if (op inside {SYS_CSRRSI, SYS_CSRRCI}) begin
      rs1     = $urandom_range(1, 31);
      operand = xlen_t'(rs1);
    end else begin
      rs1     = 6;
      operand = ($urandom_range(0, 1) == 0) ? '0 : random64();
    end
    system_op(op, address, operand, rs1, value, illegal, virt_instr, BASE_PC + 64'h5C0);
    check(!illegal, $sformatf("%s: illegal", what));
    expected = model.read_csr(address, mask);
    check((value & mask) == (expected & mask),
          $sformatf("%s: read %h, expected %h", what, value, expected));
    case (op)
      SYS_CSRRS, SYS_CSRRSI: written = model.set_clear_base(address) | operand;
      SYS_CSRRC, SYS_CSRRCI: written = model.set_clear_base(address) & ~operand;
      default:               written = operand;
    endcase
    model.write_csr(address, written);
    settle();
    flushes.delete();
    fences.delete();
    set_lines('0);
    tick(3);
    check_csr(model.priv == PRIV_M ? CSR_MIP : CSR_SIP, what);
    check_csr(CSR_HVIP, what);
    check_csr(address, what);
  endtask

  task automatic test_set_clear_lines();
    logic [11:0] m_views[5] = '{CSR_MIP, CSR_SIP, CSR_HIP, CSR_HVIP, CSR_VSIP};
    logic [11:0] hs_views[4] = '{CSR_SIP, CSR_HIP, CSR_HVIP, CSR_VSIP};
    sys_op_e     ops[5] = '{SYS_CSRRS, SYS_CSRRC, SYS_CSRRSI, SYS_CSRRCI, SYS_CSRRW};
    xlen_t       saved_mie;
    xlen_t       saved_mideleg;
    xlen_t       saved_hideleg;
    xlen_t       lines;
    ecall_to_machine("set and clear");
    saved_mie     = model.mie;
    saved_mideleg = model.mideleg;
    saved_hideleg = model.hideleg;
    m_write(CSR_MIE, '0);
    m_write(CSR_MIDELEG, IRQ_S_BITS);
    m_write(CSR_HIDELEG, IRQ_VS_BITS);
    for (int pass = 0; pass < 4; pass++) begin
      foreach (m_views[a]) begin
        foreach (ops[o]) begin
          lines = random64() & IRQ_S_BITS;
          if (lines == '0) lines = BIT << IRQ_SEI;
          set_clear_step(ops[o], m_views[a], lines, "set and clear");
        end
      end
    end
    enter_mode(PRIV_S, 1'b0, "set and clear in HS");
    for (int pass = 0; pass < 2; pass++) begin
      foreach (hs_views[a]) begin
        foreach (ops[o]) begin
          lines = random64() & IRQ_S_BITS;
          if (lines == '0) lines = BIT << IRQ_STI;
          set_clear_step(ops[o], hs_views[a], lines, "set and clear");
        end
      end
    end
    ecall_to_machine("set and clear in HS");
    m_write(CSR_MIP, '0);
    m_write(CSR_HVIP, '0);
    m_write(CSR_MIDELEG, saved_mideleg);
    m_write(CSR_HIDELEG, saved_hideleg);
    m_write(CSR_MIE, saved_mie);
  endtask

  // ==========================================================================
  // WFI
  // ==========================================================================
  // WFI in VS waits for mip and mie, then the interrupts the model enables follow it
  task automatic wfi_case(xlen_t lines, xlen_t hvip_value, xlen_t mie_value, xlen_t hideleg_value,
                          bit vs_enable, string what);
    gct_tag_t    tag;
    xlen_t       status;
    level_e      level;
    int unsigned code;
    vaddr_t      pc;
    bit          woken;
    pc = BASE_PC + 64'h200;

    m_write(CSR_MEDELEG, '0);
    m_write(CSR_MIDELEG, IRQ_S_BITS);
    m_write(CSR_HIDELEG, hideleg_value);
    m_write(CSR_MIE, mie_value);
    m_write(CSR_HVIP, hvip_value);
    status         = model.vsstatus;
    status[ST_SIE] = vs_enable;
    m_write(CSR_VSSTATUS, status);
    enter_mode(PRIV_S, 1'b1, what);
    if (model.select_interrupt(level, code)) fail($sformatf("%s: interrupt at entry", what));

    completions.delete();
    send_group(sys_group(SYS_WFI, '0, 0, pc), tag);
    wait_head(tag);
    sys_req.valid = 1'b1;
    sys_req.gct   = tag;
    sys_req.op    = SYS_WFI;
    tick();
    fx_finish[0]       = '0;
    fx_finish[0].valid = 1'b1;
    fx_finish[0].gct   = tag;
    tick(12);
    woken = model.wfi_wakes();
    check(completions.size() == int'(woken),
          $sformatf("%s: %0d completions before the lines, expected %0d", what,
                    completions.size(), woken));
    expect_no_flush($sformatf("%s: before the lines", what));

    // WFI completes before the trap, which names the next instruction
    set_lines(lines);
    tick(8);
    check(completions.size() == int'(woken || model.wfi_wakes()),
          $sformatf("%s: %0d completions after the lines", what, completions.size()));
    follow_interrupts(pc + 64'd4, what);

    ecall_to_machine(what);
    set_lines('0);
    tick(3);
    m_write(CSR_HVIP, '0);
    check_trap_state(what);
    completions.delete();
  endtask

  task automatic test_wfi();
    wfi_case('0, BIT << IRQ_VSSI, BIT << IRQ_VSSI, IRQ_VS_BITS, 1'b0,
             "WFI in VS woken by a VS interrupt it has disabled");
    wfi_case(BIT << IRQ_SSI, BIT << IRQ_VSSI, BIT << IRQ_SSI, IRQ_VS_BITS, 1'b0,
             "WFI in VS woken by an HS interrupt");
    wfi_case(BIT << IRQ_MTI, '0, BIT << IRQ_MTI, '0, 1'b1, "WFI in VS woken by an M interrupt");
    wfi_case(BIT << IRQ_SEI, BIT << IRQ_VSEI, BIT << IRQ_SEI, '0, 1'b1,
             "WFI in VS woken by SEI beside a VSEI disabled in mie");
    wfi_case(BIT << IRQ_MEI, BIT << IRQ_VSTI, (BIT << IRQ_MEI) | (BIT << IRQ_VSTI), IRQ_VS_BITS,
             1'b0, "WFI in VS woken at once by a disabled VS interrupt, then MEI");
  endtask

  // ==========================================================================
  // FENCES
  // ==========================================================================
  // One fence op at the head with random operands, checked against the kinds
  // of fence the mode and op call for
  task automatic fence_case(sys_op_e op, string what);
    gct_tag_t     tag;
    sfence_t      f;
    sfence_kind_e kind;
    xlen_t        operand;
    xlen_t        operand2;
    bit           rs1_zero;
    bit           rs2_zero;
    vaddr_t       pc;
    pc       = BASE_PC + 64'h240;
    operand  = random64();
    operand2 = random64();
    rs1_zero = 1'($urandom);
    rs2_zero = 1'($urandom);
    what     = $sformatf("%s in %s (rs1 %0s, rs2 %0s)", what, mode_name(model.priv, model.virt),
                         rs1_zero ? "x0" : "set", rs2_zero ? "x0" : "set");
    if (op == SYS_HFENCE_GVMA) kind = SFENCE_GSTAGE;
    else if (op == SYS_HFENCE_VVMA || model.virt) kind = SFENCE_GUEST;
    else kind = SFENCE_HOST;

    send_group(sys_group(op, '0, 0, pc), tag);
    wait_head(tag);
    sys_req.valid    = 1'b1;
    sys_req.gct      = tag;
    sys_req.op       = op;
    sys_req.operand  = operand;
    sys_req.operand2 = operand2;
    sys_req.rs1_zero = rs1_zero;
    sys_req.rs2_zero = rs2_zero;
    #1;
    check(!sys_resp.illegal, $sformatf("%s: illegal", what));
    @(negedge clk);
    idle();
    fx_finish[0]       = '0;
    fx_finish[0].valid = 1'b1;
    fx_finish[0].gct   = tag;
    tick(4);
    settle();

    checks++;
    if (fences.size() != 1) begin
      fail($sformatf("%s: %0d fences, expected one", what, fences.size()));
    end else begin
      f = fences[0];
      if (f.kind != kind) fail($sformatf("%s: fence %s, expected %s", what, f.kind.name(),
                                         kind.name()));
      else if (kind == SFENCE_GSTAGE) begin
        if (f.has_vmid != !rs2_zero || (!rs2_zero && f.vmid != operand2[VMID_W-1:0]))
          fail($sformatf("%s: has_vmid %0d vmid %h", what, f.has_vmid, f.vmid));
      end else begin
        if (f.has_addr != !rs1_zero || (!rs1_zero && f.vaddr != operand))
          fail($sformatf("%s: has_addr %0d vaddr %h", what, f.has_addr, f.vaddr));
        if (f.has_asid != !rs2_zero || (!rs2_zero && f.asid != operand2[ASID_W-1:0]))
          fail($sformatf("%s: has_asid %0d asid %h", what, f.has_asid, f.asid));
        if (kind == SFENCE_GUEST && f.vmid != model.hgatp[57:44])
          fail($sformatf("%s: vmid %h, expected hgatp.VMID %h", what, f.vmid,
                         model.hgatp[57:44]));
      end
    end
    fences.delete();
    expect_write_end(pc + 64'd4, 1'b0, what);
  endtask

  task automatic test_fences();
    xlen_t hgatp_value;
    m_write(CSR_MEDELEG, '0);
    m_write(CSR_MSTATUS, with_bit(model.mstatus, ST_TVM, 1'b0));
    m_write(CSR_HSTATUS, with_bit(model.hstatus, HST_VTVM, 1'b0));

    // Changes of MODE to or from Bare, and writes that keep it
    hgatp_value = {SATP_MODE_SV39, 2'b00, 14'h1A5, 44'h000_0012_3400};
    m_write(CSR_HGATP, hgatp_value);
    m_write(CSR_HGATP, {SATP_MODE_SV48, hgatp_value[59:0]});
    m_write(CSR_HGATP, {4'd5, 2'b00, 14'h2C3, 44'h000_0045_6700});
    m_write(CSR_VSATP, {SATP_MODE_SV39, 16'h0042, 44'h000_0008_8000});
    m_write(CSR_VSATP, {SATP_MODE_SV48, 16'h0043, 44'h000_0008_8000});
    m_write(CSR_VSATP, {4'd5, 16'h0044, 44'h000_0009_9000});
    check_csr(CSR_VSATP, "vsatp after a write with a bad mode");
    m_write(CSR_VSATP, '0);
    m_write(CSR_VSATP, {SATP_MODE_SV39, 16'h0045, 44'h000_0007_7000});
    check_csr(CSR_HGATP, "hgatp after a write with a bad mode");
    check_csr(CSR_VSATP, "vsatp");
    check_mode("hgatp and vsatp");

    // A guest writes vsatp through satp, where a bad mode drops the write
    enter_mode(PRIV_S, 1'b1, "satp in VS");
    hs_write(CSR_SATP, '0, "satp in VS");
    check_csr(CSR_SATP, "satp in VS");
    ecall_to_machine("satp in VS");
    check_csr(CSR_VSATP, "vsatp written as satp in VS");
    enter_mode(PRIV_S, 1'b1, "satp in VS");
    hs_write(CSR_SATP, {4'd5, 16'h0046, 44'h000_0001_1000}, "satp with a bad mode in VS");
    hs_write(CSR_SATP, {SATP_MODE_SV48, 16'h0047, 44'h000_0006_6000}, "satp in VS");
    ecall_to_machine("satp in VS");
    check_csr(CSR_VSATP, "vsatp written as satp in VS");

    // Fence ops of each mode
    for (int i = 0; i < 8; i++) begin
      fence_case(SYS_SFENCE_VMA, "SFENCE.VMA");
      fence_case(SYS_HFENCE_VVMA, "HFENCE.VVMA");
      fence_case(SYS_HFENCE_GVMA, "HFENCE.GVMA");
      enter_mode(PRIV_S, 1'b0, "fences in HS");
      fence_case(SYS_SFENCE_VMA, "SFENCE.VMA");
      fence_case(SYS_HFENCE_VVMA, "HFENCE.VVMA");
      fence_case(SYS_HFENCE_GVMA, "HFENCE.GVMA");
      ecall_to_machine("fences in HS");
      enter_mode(PRIV_S, 1'b1, "fences in VS");
      fence_case(SYS_SFENCE_VMA, "SFENCE.VMA");
      ecall_to_machine("fences in VS");
    end

    m_write(CSR_VSATP, '0);
    m_write(CSR_HGATP, '0);
    check_mode("translation off");
  endtask

  // ==========================================================================
  // FP STATE
  // ==========================================================================
  // An FP register write or a flag at completion marks FS dirty, in V=1 both fields
  task automatic fp_case(priv_e priv, bit virt, bit fp_dst, string what);
    gct_tag_t    tag;
    disp_group_t g;
    xlen_t       status;
    xlen_t       value;
    bit          illegal;
    bit          virt_instr;
    what = $sformatf("%s in %s", what, mode_name(priv, virt));
    status = model.mstatus;
    status[ST_FS+:2] = 2'b01;
    m_write(CSR_MSTATUS, status);
    status = model.vsstatus;
    status[ST_FS+:2] = 2'b01;
    m_write(CSR_VSSTATUS, status);
    enter_mode(priv, virt, what);

    g = single_group(FU_FMISC, BASE_PC + 64'h280);
    g.uop[0].dst.is_fp = fp_dst;
    send_group(g, tag);
    fp_finish        = '0;
    fp_finish.valid  = 1'b1;
    fp_finish.gct    = tag;
    fp_finish.fflags = fp_dst ? 5'h00 : 5'h01;
    tick(5);
    model.fp_dirty();
    ecall_to_machine(what);
    check_mode(what);

    system_op(SYS_CSRRS, CSR_MSTATUS, '0, 0, value, illegal, virt_instr, BASE_PC);
    check({value[63], value[ST_FS+:2]} ==
          {model.mstatus[ST_FS+:2] == 2'b11, model.mstatus[ST_FS+:2]},
          $sformatf("%s: mstatus %h, expected FS %0d", what, value, model.mstatus[ST_FS+:2]));
    system_op(SYS_CSRRS, CSR_VSSTATUS, '0, 0, value, illegal, virt_instr, BASE_PC);
    check({value[63], value[ST_FS+:2]} ==
          {model.vsstatus[ST_FS+:2] == 2'b11, model.vsstatus[ST_FS+:2]},
          $sformatf("%s: vsstatus %h, expected FS %0d", what, value, model.vsstatus[ST_FS+:2]));
    flushes.delete();
  endtask

  task automatic test_fp_dirty();
    priv_e privs[5] = '{PRIV_M, PRIV_S, PRIV_U, PRIV_S, PRIV_U};
    bit    virts[5] = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b1};
    m_write(CSR_MEDELEG, '0);
    for (int m = 0; m < 5; m++) begin
      fp_case(privs[m], virts[m], 1'b1, "FP register write");
      fp_case(privs[m], virts[m], 1'b0, "FP flag");
    end
  endtask

  // ==========================================================================
  // RESET VALUES
  // ==========================================================================
  task automatic test_reset_values();
    logic [11:0] addresses[$] = '{
      CSR_MSTATUS, CSR_MEDELEG, CSR_MIDELEG, CSR_MIE, CSR_MIP, CSR_MTVAL2, CSR_MTINST,
      CSR_HSTATUS, CSR_HEDELEG, CSR_HIDELEG, CSR_HIE, CSR_HIP, CSR_HVIP, CSR_HTVAL, CSR_HTINST,
      CSR_HGATP, CSR_HTIMEDELTA, CSR_HCOUNTEREN, CSR_HGEIE, CSR_HGEIP,
      CSR_VSSTATUS, CSR_VSIE, CSR_VSIP, CSR_VSTVEC, CSR_VSSCRATCH, CSR_VSEPC, CSR_VSCAUSE,
      CSR_VSTVAL, CSR_VSATP
    };
    foreach (addresses[i]) check_csr(addresses[i], "reset value");
  endtask

  // An interrupt over groups in flight in V=1 reports the oldest one
  task automatic test_interrupt_in_flight();
    gct_tag_t tags[2];
    xlen_t    lines[3] = '{BIT << IRQ_SEI, BIT << IRQ_MEI, BIT << IRQ_STI};
    priv_e    privs[2] = '{PRIV_S, PRIV_U};
    string    what;
    m_write(CSR_MEDELEG, '0);
    m_write(CSR_MIDELEG, IRQ_S_BITS);
    m_write(CSR_HIDELEG, IRQ_VS_BITS);
    m_write(CSR_MIE, IRQ_M_BITS | IRQ_S_BITS);
    for (int m = 0; m < 2; m++) begin
      foreach (lines[l]) begin
        what = $sformatf("lines %h over two groups in %s", lines[l], mode_name(privs[m], 1'b1));
        enter_mode(privs[m], 1'b1, what);
        send_group(single_group(FU_LD, BASE_PC + 64'h400), tags[0]);
        send_group(single_group(FU_ALU, BASE_PC + 64'h404), tags[1]);
        fx_finish[0]       = '0;
        fx_finish[0].valid = 1'b1;
        fx_finish[0].gct   = tags[1];
        set_lines(lines[l]);
        tick(2);
        follow_interrupts(BASE_PC + 64'h400, what);
        ecall_to_machine(what);
        set_lines('0);
        tick(3);
        check_trap_state(what);
      end
    end
    m_write(CSR_MIDELEG, '0);
    m_write(CSR_HIDELEG, '0);
    m_write(CSR_MIE, BIT << IRQ_MSI);
  endtask

  // ==========================================================================
  // WARL FIELDS
  // ==========================================================================
  task automatic test_warl();
    logic [11:0] addresses[$] = '{
      CSR_MEDELEG, CSR_HEDELEG, CSR_MIDELEG, CSR_HIDELEG, CSR_HVIP, CSR_MIE, CSR_HCOUNTEREN
    };
    expect_misa();
    foreach (addresses[i]) begin
      m_write(addresses[i], '1);
      check_csr(addresses[i], "all ones");
      m_write(addresses[i], '0);
      check_csr(addresses[i], "zero");
    end

    // hie and hip are views of mie and mip
    m_write(CSR_HIE, '1);
    check_csr(CSR_MIE, "hie write");
    check_csr(CSR_HIE, "hie write");
    m_write(CSR_HIP, '1);
    check_csr(CSR_HVIP, "hip write");
    check_csr(CSR_MIP, "hip write");
    m_write(CSR_HIDELEG, '1);
    check_csr(CSR_VSIE, "vsie through hideleg");
    check_csr(CSR_VSIP, "vsip through hideleg");
    m_write(CSR_HVIP, '0);
    m_write(CSR_HIDELEG, '0);
    m_write(CSR_MIE, '0);

    m_write(CSR_HSTATUS, '1);
    check_csr(CSR_HSTATUS, "all ones");
    check_mode("hstatus all ones");
    m_write(CSR_HSTATUS, '0);
    check_csr(CSR_HSTATUS, "zero");
    m_write(CSR_HGEIE, '1);
    check_csr(CSR_HGEIE, "no guest external interrupts");
    check_csr(CSR_HGEIP, "no guest external interrupts");
  endtask

  task automatic expect_misa();
    xlen_t value;
    bit    illegal;
    bit    virt_instr;
    system_op(SYS_CSRRS, CSR_MISA, '0, 0, value, illegal, virt_instr, BASE_PC);
    check(!illegal && value == 64'h8000_0000_0014_11AD,
          $sformatf("misa %h, expected RV64IMAFDCHSU", value));
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    errors       = 0;
    checks       = 0;
    group_checks = 0;
    group_errors = 0;
    cycle        = 0;
    irq_m_ext    = 1'b0;
    irq_s_ext    = 1'b0;
    irq_m_timer  = 1'b0;
    irq_m_soft   = 1'b0;
    irq_s_timer  = 1'b0;
    irq_s_soft   = 1'b0;
    time_value   = 64'd1000;
    fetch_htrap  = '0;
    sfence_delay = '0;
    fence_i_done = 1'b0;
    model        = new();
    model.time_value = time_value;
    idle();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    tick(2);
    check_mode("reset");
    test_reset_values();
    group_done("reset values");

    m_write(CSR_MTVEC, M_VECTOR);
    m_write(CSR_STVEC, S_VECTOR);
    m_write(CSR_VSTVEC, VS_VECTOR);

    test_warl();
    group_done("WARL fields");
    m_write(CSR_MIE, BIT << IRQ_MSI);
    test_mprv();
    group_done("MPRV and MPV");
    test_returns();
    group_done("MRET and SRET");
    test_spvp();
    group_done("SPVP");

    test_exception_matrix();
    group_done("exception matrix");
    test_exception_random();
    group_done("random exceptions");
    test_exception_record();
    group_done("exception record");
    test_csr_routing();
    group_done("CSR verdict routing");

    test_interrupt_matrix();
    group_done("interrupt matrix");
    test_interrupt_random();
    group_done("random interrupts");

    test_wfi();
    group_done("WFI");
    test_enable_by_write();
    group_done("enables written");
    test_interrupt_in_flight();
    group_done("interrupts in flight");
    test_random_walk();
    group_done("random walk");
    test_set_clear_lines();
    group_done("set and clear beside the lines");

    test_fences();
    group_done("fences");
    test_fp_dirty();
    group_done("FP state");

    test_csr_classes();
    group_done("CSR address classes");
    test_csr_tvm();
    group_done("TVM and VTVM");
    test_csr_counters();
    group_done("counter enables");
    test_csr_fp();
    group_done("FP CSRs");

    $display("%0d checks, %0d failed", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED (watchdog)");
    $finish;
  end

endmodule

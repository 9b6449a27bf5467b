// Directed tests of the completion table: order, trims, flushes, traps and CSRs.
module tb_gct;

  import enc_pkg::*;

  localparam int unsigned WATCHDOG = 20000;
  localparam vaddr_t      BASE_PC  = 64'h8000_1000;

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
  bus_err_t                   bus_err;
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
  logic                       sq_empty;
  logic                       side_effect;
  sys_req_t                   sys_req;
  sys_resp_t                  sys_resp;
  csr_bus_t                   mmu_csr;
  xlen_t                      mmu_rdata;
  sfence_t                    sfence;
  logic                       sfence_done;
  logic                       fence_i;
  logic                       fence_i_done;
  complete_t                  complete;
  flush_t                     flush;
  csr_state_t                 csr;

  enc_gct u_dut (
    .clk_i                  (clk),
    .rst_ni                 (rst_n),
    .boot_addr_i            (64'h8000_0000),
    .hart_id_i              (64'd5),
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
    .lsu_gct_sq_empty_i     (sq_empty),
    .lsu_gct_side_effect_i  (side_effect),
    .fxu_gct_sys_i          (sys_req),
    .gct_fxu_sys_o          (sys_resp),
    .gct_mmu_csr_o          (mmu_csr),
    .mmu_gct_csr_rdata_i    (mmu_rdata),
    .gct_mmu_sfence_o       (sfence),
    .mmu_gct_sfence_done_i  (sfence_done),
    .gct_ifu_fence_i_o      (fence_i),
    .ifu_gct_fence_i_done_i (fence_i_done),
    .dcu_gct_bus_err_i      (bus_err),
    .gct_complete_o         (complete),
    .gct_flush_o            (flush),
    .gct_csr_o              (csr)
  );

  // PC table of the FXU, written at rename
  vaddr_t pc_table [GCT_DEPTH];

  always @(posedge clk) begin
    if (rename.valid) pc_table[rename.gct.idx] <= rename.start_pc;
  end

  assign head_pc = pc_table[head.idx];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // MONITOR
  // ==========================================================================
  complete_t completions [$];
  flush_t    flushes [$];
  int        errors;
  int        cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && complete.valid) completions.push_back(complete);
    if (rst_n && flush.valid) flushes.push_back(flush);
  end

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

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

  // Dispatch in G2 and rename in D3; returns the group tag
  task automatic send_group(disp_group_t g, output gct_tag_t tag);
    @(negedge clk);
    idle();
    tag      = tail;
    dispatch = g;
    @(negedge clk);
    idle();
    rename       = '0;
    rename.valid = 1'b1;
    rename.gct   = tag;
    rename.br    = g.br;
    rename.start_pc = g.start_pc;
    rename.length   = g.length;
    for (int k = 0; k < SLOTS; k++) begin
      rename.uop[k].uop  = g.uop[k];
      rename.uop[k].pdst = PREG_W'(g.uop[k].dst_valid ? 40 + k : 0);
      rename.uop[k].bq_id = '{side: 1'b1, idx: 3'd4};
    end
    @(negedge clk);
    idle();
  endtask

  task automatic finish_slot(gct_tag_t tag, int slot, exc_cause_e cause = EXC_ILLEGAL,
                             bit exc = 1'b0, xlen_t tval = '0, int bus = 0);
    finish_t f;
    f           = '0;
    f.valid     = 1'b1;
    f.gct       = tag;
    f.slot      = SLOT_W'(slot);
    f.exc.valid = exc;
    f.exc.cause = cause;
    f.tval      = tval;
    case (bus)
      0: fx_finish[0] = f;
      1: fx_finish[1] = f;
      2: ls_finish[0] = f;
      3: ls_finish[1] = f;
      default: fp_finish = f;
    endcase
  endtask

  function automatic disp_group_t group_of(int slots, vaddr_t pc);
    disp_group_t g;
    g          = '0;
    g.valid    = 1'b1;
    g.start_pc = pc;
    g.length   = 4'(4 * slots);
    for (int k = 0; k < slots; k++) g.uop[k] = alu(k + 1, 4 * k);
    return g;
  endfunction

  function automatic disp_group_t sys_group(sys_op_e op, logic [11:0] address, int dst, vaddr_t pc);
    disp_group_t g;
    g               = '0;
    g.valid         = 1'b1;
    g.start_pc      = pc;
    g.length        = 4'd4;
    g.serial        = 1'b1;
    g.uop[0]        = alu(dst, 0);
    g.uop[0].fu     = FU_SYS;
    g.uop[0].op     = OP_W'(op);
    g.uop[0].at_head = 1'b1;
    g.uop[0].imm    = {20'b0, address};
    return g;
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

  // One system op at the head; the response is sampled in its EX
  task automatic system_op(sys_op_e op, logic [11:0] address, xlen_t operand, bit rs1_zero,
                           output xlen_t rdata, output bit illegal, input vaddr_t pc = BASE_PC);
    gct_tag_t tag;
    send_group(sys_group(op, address, 5, pc), tag);
    wait_head(tag);
    sys_req.valid    = 1'b1;
    sys_req.gct      = tag;
    sys_req.op       = op;
    sys_req.csr      = address;
    sys_req.operand  = operand;
    sys_req.rs1_zero = rs1_zero;
    sys_req.rs2_zero = 1'b1;
    #1;
    rdata   = sys_resp.rdata;
    illegal = sys_resp.illegal;
    @(negedge clk);
    idle();
    finish_slot(tag, 0, EXC_ILLEGAL, illegal);
    tick(6);
  endtask

  task automatic csr_read(logic [11:0] address, output xlen_t value);
    bit illegal;
    system_op(SYS_CSRRS, address, '0, 1'b1, value, illegal);
    if (illegal) fail($sformatf("read of csr %03h illegal", address));
  endtask

  task automatic csr_write(logic [11:0] address, xlen_t value);
    xlen_t old;
    bit    illegal;
    system_op(SYS_CSRRW, address, value, 1'b0, old, illegal);
    if (illegal) fail($sformatf("write of csr %03h illegal", address));
  endtask

  task automatic expect_csr(logic [11:0] address, xlen_t expected, string what);
    xlen_t value;
    csr_read(address, value);
    if (value !== expected) begin
      fail($sformatf("%s: csr %03h = %h, expected %h", what, address, value, expected));
    end
  endtask

  task automatic expect_flush(flush_kind_e kind, vaddr_t pc, bit scalar, string what);
    flush_t f;
    if (flushes.size() != 1) begin
      fail($sformatf("%s: %0d flushes seen, expected one", what, flushes.size()));
      flushes.delete();
      return;
    end
    f = flushes.pop_front();
    if (f.kind != kind || f.pc != pc || f.scalar != scalar)
      fail($sformatf("%s: flush %s pc %h scalar %0d, expected %s pc %h scalar %0d", what,
                     f.kind.name(), f.pc, f.scalar, kind.name(), pc, scalar));
  endtask

  task automatic expect_no_flush(string what);
    if (flushes.size() != 0) fail($sformatf("%s: unexpected flush", what));
    flushes.delete();
  endtask

  // ==========================================================================
  // TESTS
  // ==========================================================================
  task automatic test_in_order();
    gct_tag_t  tags [3];
    complete_t c;
    xlen_t     instret_start;
    xlen_t     instret_end;
    csr_read(CSR_MINSTRET, instret_start);
    completions.delete();
    for (int i = 0; i < 3; i++) send_group(group_of(3 - i, BASE_PC + 64'(16 * i)), tags[i]);
    if (free != GCT_IDX_W'(GCT_DEPTH - 3)) fail($sformatf("free %0d after three groups", free));

    // Finish youngest first; nothing may complete before the oldest is done
    for (int i = 2; i >= 0; i--) begin
      for (int k = 0; k < 3 - i; k++) finish_slot(tags[i], k, EXC_ILLEGAL, 1'b0, '0, k + 2);
      tick(2);
      if (i > 0 && completions.size() != 0) fail("completion before the oldest group finished");
    end
    tick(3);
    if (completions.size() != 3) fail($sformatf("%0d completions, expected 3", completions.size()));
    for (int i = 0; i < 3 && completions.size() > 0; i++) begin
      c = completions.pop_front();
      if (c.gct != tags[i]) fail("completion order");
      if (c.start_pc != BASE_PC + 64'(16 * i)) fail("completion start pc");
      for (int k = 0; k < SLOTS; k++) begin
        if (c.slot[k].live != (k < 3 - i)) fail($sformatf("group %0d slot %0d live", i, k));
        if (k < 3 - i && c.slot[k].pdst != PREG_W'(40 + k)) fail("completion pdst");
      end
    end
    if (!empty || free != GCT_IDX_W'(GCT_DEPTH)) fail("table not empty after completions");
    csr_read(CSR_MINSTRET, instret_end);
    // Six instructions and the CSR read that sampled the first value
    if (instret_end != instret_start + 64'd7) begin
      fail($sformatf("minstret advanced by %0d, expected 7", instret_end - instret_start));
    end
    completions.delete();
  endtask

  task automatic test_mispredict();
    gct_tag_t    tags [3];
    disp_group_t g;
    complete_t   c;
    completions.delete();
    g = group_of(3, BASE_PC + 64'h100);
    g.uop[0].fu = FU_BR;
    g.br.valid  = 1'b1;
    g.br.slot   = '0;
    send_group(g, tags[0]);
    send_group(group_of(2, BASE_PC + 64'h200), tags[1]);
    send_group(group_of(1, BASE_PC + 64'h300), tags[2]);
    redirect.valid = 1'b1;
    redirect.gct   = tags[0];
    redirect.slot  = '0;
    finish_slot(tags[0], 0);
    tick();
    if (free != GCT_IDX_W'(GCT_DEPTH - 1)) fail($sformatf("free %0d after mispredict", free));
    tick(3);
    if (completions.size() != 1) fail("trimmed group did not complete");
    if (completions.size() > 0) begin
      c = completions.pop_front();
      if (c.gct != tags[0] || c.slot[0].live != 1'b1 || c.slot[1].live || c.slot[2].live)
        fail("trimmed group completion");
      if (!c.has_branch || c.bq_id != bq_id_t'{side: 1'b1, idx: 3'd4}) begin
        fail("branch-queue entry at completion");
      end
    end
    expect_no_flush("mispredict");
  endtask

  // Every entry in use, then the head finishes last
  task automatic test_full_table();
    gct_tag_t  tags [GCT_DEPTH];
    complete_t c;
    completions.delete();
    for (int i = 0; i < GCT_DEPTH; i++) begin
      send_group(group_of(1, BASE_PC + 64'h2000 + 64'(4 * i)), tags[i]);
      if (i > 0) finish_slot(tags[i], 0);
    end
    tick();
    if (free != '0) fail($sformatf("free %0d with a full table", free));
    finish_slot(tags[0], 0);
    tick(GCT_DEPTH + 4);
    if (completions.size() != GCT_DEPTH) begin
      fail($sformatf("%0d completions from a full table", completions.size()));
    end
    for (int i = 0; i < GCT_DEPTH && completions.size() > 0; i++) begin
      c = completions.pop_front();
      if (c.gct != tags[i]) fail("completion order from a full table");
    end
    if (!empty) fail("table not empty after draining it");
    completions.delete();
  endtask

  task automatic test_scalar_flush();
    gct_tag_t tag;
    send_group(group_of(3, BASE_PC + 64'h400), tag);
    finish_slot(tag, 2, EXC_LOAD_PAGE, 1'b1, 64'h1234, 2);
    tick(4);
    expect_flush(FLUSH_SCALAR, BASE_PC + 64'h400, 1'b1, "scalar flush");
    if (!empty) fail("table not empty after scalar flush");
  endtask

  task automatic test_order_flush();
    gct_tag_t tags [2];
    send_group(group_of(1, BASE_PC + 64'h500), tags[0]);
    send_group(group_of(2, BASE_PC + 64'h510), tags[1]);
    order.valid  = 1'b1;
    order.gct    = tags[1];
    order.scalar = 1'b1;
    tick(3);
    expect_no_flush("ordering violation behind an unfinished group");
    finish_slot(tags[0], 0);
    tick(4);
    expect_flush(FLUSH_ORDER, BASE_PC + 64'h510, 1'b1, "ordering violation");
    completions.delete();
  endtask

  task automatic test_trap_and_return();
    gct_tag_t    tag;
    disp_group_t g;
    xlen_t       value;
    bit          illegal;

    // Load access fault alone in its group, at offset 6
    csr_write(CSR_MTVEC, 64'h8000_4001);
    expect_flush(FLUSH_REFETCH, BASE_PC + 64'd4, 1'b0, "mtvec write refetch");
    g = group_of(1, BASE_PC + 64'h600);
    g.uop[0].pc_offset = 4'd6;
    send_group(g, tag);
    finish_slot(tag, 0, EXC_LOAD_ACCESS, 1'b1, 64'hdead_beef, 3);
    tick(4);
    expect_flush(FLUSH_TRAP, 64'h8000_4000, 1'b0, "load access fault");
    expect_csr(CSR_MEPC, BASE_PC + 64'h606, "mepc");
    expect_csr(CSR_MCAUSE, 64'd5, "mcause");
    expect_csr(CSR_MTVAL, 64'hdead_beef, "mtval");

    // ECALL from M, then MRET into U with MPP = U
    system_op(SYS_ECALL, '0, '0, 1'b1, value, illegal, BASE_PC + 64'h700);
    expect_flush(FLUSH_TRAP, 64'h8000_4000, 1'b0, "ecall");
    expect_csr(CSR_MCAUSE, 64'd11, "ecall cause");
    expect_csr(CSR_MEPC, BASE_PC + 64'h700, "ecall epc");
    flushes.delete();
    csr_write(CSR_MSTATUS, 64'h0000_0000_0000_0080);
    flushes.delete();
    system_op(SYS_MRET, '0, '0, 1'b1, value, illegal);
    if (illegal) fail("mret illegal in M");
    expect_flush(FLUSH_XRET, BASE_PC + 64'h700, 1'b0, "mret");
    if (csr.priv != PRIV_U) fail("mret did not enter U mode");

    // In U mode mstatus is out of reach, and ECALL reports cause 8
    system_op(SYS_CSRRS, CSR_MSTATUS, '0, 1'b1, value, illegal);
    if (!illegal) fail("mstatus readable from U mode");
    expect_flush(FLUSH_TRAP, 64'h8000_4000, 1'b0, "illegal csr in U");
    if (csr.priv != PRIV_M) fail("trap did not return to M");
    expect_csr(CSR_MCAUSE, 64'd2, "illegal cause");
    expect_csr(CSR_MTVAL, 64'h3000_22F3, "instruction bits of the illegal access");
    expect_csr(CSR_MSTATUS, 64'h0000_000A_0000_0080, "mstatus after trap from U");
    flushes.delete();
  endtask

  task automatic test_delegation();
    xlen_t value;
    bit    illegal;

    // ECALL from U delegated to S, then SRET back to U
    csr_write(CSR_STVEC, 64'h8000_6000);
    csr_write(CSR_MEDELEG, 64'h100);
    csr_write(CSR_MSTATUS, 64'h0);
    flushes.delete();
    system_op(SYS_MRET, '0, '0, 1'b1, value, illegal, BASE_PC + 64'hE00);
    flushes.delete();
    if (csr.priv != PRIV_U) fail("mret to U");
    system_op(SYS_ECALL, '0, '0, 1'b1, value, illegal, BASE_PC + 64'hE40);
    expect_flush(FLUSH_TRAP, 64'h8000_6000, 1'b0, "delegated ecall");
    if (csr.priv != PRIV_S) fail("delegated trap did not enter S");
    expect_csr(CSR_SCAUSE, 64'd8, "scause");
    expect_csr(CSR_SEPC, BASE_PC + 64'hE40, "sepc");
    expect_csr(CSR_SSTATUS, 64'h0000_0002_0000_0000, "sstatus after trap from U");
    flushes.delete();
    system_op(SYS_SRET, '0, '0, 1'b1, value, illegal, BASE_PC + 64'hE80);
    if (illegal) fail("sret illegal in S");
    expect_flush(FLUSH_XRET, BASE_PC + 64'hE40, 1'b0, "sret");
    if (csr.priv != PRIV_U) fail("sret did not return to U");

    // SRET from U is illegal and traps to M, since cause 2 is not delegated
    system_op(SYS_SRET, '0, '0, 1'b1, value, illegal, BASE_PC + 64'hEC0);
    if (!illegal) fail("sret legal in U");
    expect_flush(FLUSH_TRAP, 64'h8000_4000, 1'b0, "sret in U");
    if (csr.priv != PRIV_M) fail("illegal sret did not trap to M");
    csr_write(CSR_MEDELEG, 64'h0);
    flushes.delete();
  endtask

  task automatic test_decode_exception();
    gct_tag_t    tag;
    disp_group_t g;
    g = group_of(1, BASE_PC + 64'h800);
    g.uop[0].fu        = FU_NONE;
    g.uop[0].exc.valid = 1'b1;
    g.uop[0].exc.cause = EXC_ILLEGAL;
    g.uop[0].imm       = 32'hffff_ffff;
    send_group(g, tag);
    tick(3);
    expect_flush(FLUSH_TRAP, 64'h8000_4000, 1'b0, "decode exception");
    expect_csr(CSR_MTVAL, 64'h0000_0000_ffff_ffff, "illegal instruction bits");

    g.uop[0].exc.cause   = EXC_INSTR_PAGE;
    g.uop[0].exc_tval_hi = 1'b1;
    g.uop[0].pc_offset   = 4'd14;
    flushes.delete();
    send_group(g, tag);
    tick(3);
    expect_flush(FLUSH_TRAP, 64'h8000_4000, 1'b0, "fetch page fault");
    expect_csr(CSR_MTVAL, BASE_PC + 64'h800 + 64'd16, "page fault on second half");
    flushes.delete();
  endtask

  task automatic test_fences();
    gct_tag_t tag;
    int       guard;

    // FENCE.I waits for the SQ, then holds its request until done
    completions.delete();
    sq_empty = 1'b0;
    send_group(sys_group(SYS_FENCE_I, '0, 0, BASE_PC + 64'h900), tag);
    wait_head(tag);
    sys_req.valid = 1'b1;
    sys_req.gct   = tag;
    sys_req.op    = SYS_FENCE_I;
    @(negedge clk);
    idle();
    finish_slot(tag, 0);
    tick(5);
    if (fence_i) fail("FENCE.I requested with stores in the SQ");
    sq_empty = 1'b1;
    tick(3);
    if (!fence_i) fail("FENCE.I not requested");
    if (completions.size() != 0) fail("FENCE.I completed before done");
    fence_i_done = 1'b1;
    tick();
    fence_i_done = 1'b0;
    tick(4);
    if (fence_i) fail("FENCE.I request held after done");
    if (completions.size() != 1) fail("FENCE.I did not complete");
    completions.delete();
    expect_flush(FLUSH_REFETCH, BASE_PC + 64'h904, 1'b0, "FENCE.I refetch");

    // SFENCE.VMA with an address: one request, then the refetch
    send_group(sys_group(SYS_SFENCE_VMA, '0, 0, BASE_PC + 64'hA00), tag);
    wait_head(tag);
    sys_req.valid    = 1'b1;
    sys_req.gct      = tag;
    sys_req.op       = SYS_SFENCE_VMA;
    sys_req.operand  = 64'h4000_0000;
    sys_req.rs2_zero = 1'b1;
    @(negedge clk);
    idle();
    finish_slot(tag, 0);
    guard = 0;
    while (!sfence.valid && guard < 20) begin
      @(negedge clk);
      guard++;
    end
    if (!sfence.valid || !sfence.has_addr || sfence.has_asid || sfence.vaddr != 64'h4000_0000)
      fail("SFENCE.VMA request");
    tick();
    if (sfence.valid) fail("SFENCE.VMA request longer than one cycle");
    tick(3);
    sfence_done = 1'b1;
    tick();
    sfence_done = 1'b0;
    tick(4);
    expect_flush(FLUSH_REFETCH, BASE_PC + 64'hA04, 1'b0, "SFENCE.VMA refetch");
    completions.delete();
  endtask

  task automatic test_csr_warl();
    xlen_t value;
    bit    illegal;
    expect_csr(CSR_MISA, 64'h8000_0000_0014_11AD, "misa");
    expect_csr(CSR_MHARTID, 64'd5, "mhartid");
    csr_write(CSR_SATP, 64'h5000_0000_0000_1234);
    expect_csr(CSR_SATP, 64'h0, "satp with an unsupported mode");
    csr_write(CSR_SATP, 64'h8001_2000_0000_1234);
    expect_csr(CSR_SATP, 64'h8001_2000_0000_1234, "satp Sv39");
    if (csr.satp_mode != SATP_MODE_SV39) fail("satp mode not sent");
    csr_write(CSR_MEDELEG, '1);
    expect_csr(CSR_MEDELEG, 64'hFC_B7FE, "medeleg mask");
    csr_write(CSR_MEDELEG, '0);
    csr_write(CSR_MINSTRET, 64'd100);
    expect_csr(CSR_MINSTRET, 64'd100, "minstret write replaces the writer's own count");
    expect_csr(CSR_MINSTRET, 64'd101, "minstret counts the read after the write");
    csr_write(CSR_MDISPCTL, 64'd1);
    if (!csr.scalar_mode) fail("dispatch mode not scalar");
    csr_write(CSR_MDISPCTL, 64'd0);
    system_op(SYS_CSRRW, CSR_MVENDORID, 64'd1, 1'b0, value, illegal);
    if (!illegal) fail("write to a read-only CSR accepted");
    system_op(SYS_CSRRS, CSR_FFLAGS, '0, 1'b1, value, illegal);
    if (!illegal) fail("fflags readable with FS off");
    csr_write(CSR_MSTATUS, 64'h0000_0000_0000_2000);
    csr_write(CSR_FCSR, 64'hFF);
    expect_csr(CSR_FRM, 64'h7, "frm from fcsr");
    expect_csr(CSR_MSTATUS, 64'h8000_000A_0000_6000, "FS dirty after an FP CSR write");
    flushes.delete();
  endtask

  task automatic test_interrupt();
    gct_tag_t tag;
    xlen_t    value;
    bit       illegal;
    csr_write(CSR_MIE, 64'h80);
    csr_write(CSR_MSTATUS, 64'h8);
    flushes.delete();
    send_group(group_of(2, BASE_PC + 64'hB00), tag);
    irq_m_timer = 1'b1;
    tick(5);
    irq_m_timer = 1'b0;
    expect_flush(FLUSH_TRAP, 64'h8000_4000 + 64'd28, 1'b0, "timer interrupt, vectored");
    expect_csr(CSR_MCAUSE, 64'h8000_0000_0000_0007, "interrupt cause");
    expect_csr(CSR_MEPC, BASE_PC + 64'hB00, "interrupt epc");
    flushes.delete();

    // A serializer at the head completes before the interrupt is taken, which
    // then comes with the table empty and restarts after the serializer
    csr_write(CSR_MSTATUS, 64'h8);
    flushes.delete();
    completions.delete();
    irq_m_timer = 1'b1;
    system_op(SYS_CSRRS, CSR_MSCRATCH, '0, 1'b1, value, illegal, BASE_PC + 64'hB40);
    irq_m_timer = 1'b0;
    if (completions.size() != 1) fail("serializer did not complete before the interrupt");
    expect_flush(FLUSH_TRAP, 64'h8000_4000 + 64'd28, 1'b0, "interrupt after a serializer");
    expect_csr(CSR_MEPC, BASE_PC + 64'hB44, "epc after a serializer");
    flushes.delete();
    completions.delete();
  endtask

  // ==========================================================================
  // PRIVILEGE, DELEGATION AND TRAPS FROM MSTATUS
  // ==========================================================================
  localparam xlen_t MSTATUS_SIE  = 64'h2;
  localparam xlen_t MSTATUS_MIE  = 64'h8;
  localparam xlen_t MSTATUS_MPP_S = 64'h800;
  localparam xlen_t MSTATUS_MPRV = 64'h2_0000;
  localparam xlen_t MSTATUS_TVM  = 64'h10_0000;
  localparam xlen_t MSTATUS_TW   = 64'h20_0000;
  localparam xlen_t MSTATUS_TSR  = 64'h40_0000;
  localparam vaddr_t M_VECTOR    = 64'h8000_4000;
  localparam vaddr_t S_VECTOR    = 64'h8000_6000;

  localparam vaddr_t RETURN_PC   = BASE_PC + 64'h1F40;

  // Back to M through an ECALL, which no test delegates
  task automatic to_machine();
    xlen_t value;
    bit    illegal;
    // An ECALL from VS may be delegated to HS, and a second one leaves HS
    for (int i = 0; i < 2 && csr.priv != PRIV_M; i++) begin
      system_op(SYS_ECALL, '0, '0, 1'b1, value, illegal, BASE_PC + 64'h1F80);
    end
    if (csr.priv != PRIV_M) fail("ECALL did not return to M");
    flushes.delete();
  endtask

  // Enter a privilege through MRET to RETURN_PC with the given mstatus. Only
  // the return flush is dropped, so an interrupt taken at once stays queued.
  task automatic enter_mode(priv_e priv, xlen_t status);
    xlen_t value;
    bit    illegal;
    to_machine();
    csr_write(CSR_MEPC, RETURN_PC);
    csr_write(CSR_MSTATUS, status | (xlen_t'(priv) << 11));
    flushes.delete();
    system_op(SYS_MRET, '0, '0, 1'b1, value, illegal, BASE_PC + 64'h1F00);
    if (illegal) fail($sformatf("mret to %s illegal", priv.name()));
    if (flushes.size() == 0 || flushes[0].kind != FLUSH_XRET || flushes[0].pc != RETURN_PC) begin
      fail($sformatf("mret to %s: no return flush", priv.name()));
    end else begin
      void'(flushes.pop_front());
    end
    if (flushes.size() == 0 && csr.priv != priv) fail($sformatf("mret to %s", priv.name()));
  endtask

  // One op at the head from a lower mode that must trap with cause 2
  task automatic expect_illegal_op(sys_op_e op, logic [11:0] address, priv_e target, string what);
    xlen_t value;
    bit    illegal;
    system_op(op, address, '0, 1'b1, value, illegal, BASE_PC + 64'h1E00);
    if (!illegal) fail($sformatf("%s: accepted", what));
    expect_flush(FLUSH_TRAP, (target == PRIV_S) ? S_VECTOR : M_VECTOR, 1'b0, what);
    if (csr.priv != target) fail($sformatf("%s: trap went to %s", what, csr.priv.name()));
  endtask

  task automatic expect_legal_op(sys_op_e op, logic [11:0] address, string what);
    xlen_t value;
    bit    illegal;
    system_op(op, address, '0, 1'b1, value, illegal, BASE_PC + 64'h1D00);
    if (illegal) fail($sformatf("%s: illegal", what));
    flushes.delete();
  endtask

  task automatic test_mstatus_traps();
    csr_write(CSR_MTVEC, M_VECTOR);
    csr_write(CSR_STVEC, S_VECTOR);
    csr_write(CSR_MEDELEG, '0);
    flushes.delete();

    // TVM: satp and SFENCE.VMA trap in S, stay legal in M
    enter_mode(PRIV_S, MSTATUS_TVM);
    expect_illegal_op(SYS_CSRRS, CSR_SATP, PRIV_M, "satp read in S with TVM");
    enter_mode(PRIV_S, MSTATUS_TVM);
    expect_illegal_op(SYS_SFENCE_VMA, '0, PRIV_M, "SFENCE.VMA in S with TVM");
    expect_legal_op(SYS_CSRRS, CSR_SATP, "satp read in M with TVM");
    enter_mode(PRIV_S, 64'h0);
    expect_legal_op(SYS_CSRRS, CSR_SATP, "satp read in S without TVM");
    expect_illegal_op(SYS_CSRRS, CSR_MSTATUS, PRIV_M, "mstatus read in S");

    // TSR: SRET traps in S
    enter_mode(PRIV_S, MSTATUS_TSR);
    expect_illegal_op(SYS_SRET, '0, PRIV_M, "SRET in S with TSR");

    // TW: WFI traps below M; in U it traps whatever TW says
    enter_mode(PRIV_S, MSTATUS_TW);
    expect_illegal_op(SYS_WFI, '0, PRIV_M, "WFI in S with TW");
    enter_mode(PRIV_U, 64'h0);
    expect_illegal_op(SYS_WFI, '0, PRIV_M, "WFI in U");
    enter_mode(PRIV_U, 64'h0);
    expect_illegal_op(SYS_SFENCE_VMA, '0, PRIV_M, "SFENCE.VMA in U");
    enter_mode(PRIV_U, 64'h0);
    expect_illegal_op(SYS_CSRRS, CSR_SSTATUS, PRIV_M, "sstatus read in U");

    // Illegal instructions from U go to S when delegated
    csr_write(CSR_MEDELEG, 64'h4);
    enter_mode(PRIV_U, 64'h0);
    expect_illegal_op(SYS_SRET, '0, PRIV_S, "SRET in U delegated");
    expect_csr(CSR_SCAUSE, 64'd2, "delegated illegal cause");
    to_machine();
    csr_write(CSR_MEDELEG, '0);
    flushes.delete();
  endtask

  // Page faults with their address, delegated by medeleg from U and S only
  task automatic test_page_fault_delegation();
    gct_tag_t    tag;
    disp_group_t g;
    csr_write(CSR_MEDELEG, 64'hB000);
    flushes.delete();

    enter_mode(PRIV_U, 64'h0);
    g = group_of(1, BASE_PC + 64'h1100);
    g.uop[0].fu = FU_LD;
    send_group(g, tag);
    finish_slot(tag, 0, EXC_LOAD_PAGE, 1'b1, 64'h0000_7FFF_1234_5678, 2);
    tick(4);
    expect_flush(FLUSH_TRAP, S_VECTOR, 1'b0, "load page fault from U");
    if (csr.priv != PRIV_S) fail("load page fault not delegated to S");
    expect_csr(CSR_SCAUSE, 64'd13, "scause of a load page fault");
    expect_csr(CSR_STVAL, 64'h0000_7FFF_1234_5678, "stval holds the faulting address");
    expect_csr(CSR_SEPC, BASE_PC + 64'h1100, "sepc of a load page fault");
    expect_csr(CSR_SSTATUS, 64'h0000_0002_0000_0000, "SPP is U after a trap from U");

    // From S the store page fault stays in S, with SPP set
    g = group_of(1, BASE_PC + 64'h1140);
    g.uop[0].fu = FU_STA;
    send_group(g, tag);
    finish_slot(tag, 0, EXC_STORE_PAGE, 1'b1, 64'hFFFF_FFFF_8000_0010, 3);
    tick(4);
    expect_flush(FLUSH_TRAP, S_VECTOR, 1'b0, "store page fault from S");
    expect_csr(CSR_SCAUSE, 64'd15, "scause of a store page fault");
    expect_csr(CSR_STVAL, 64'hFFFF_FFFF_8000_0010, "stval of a store page fault");

    // SRET returns to S; an instruction page fault there is delegated too
    begin
      xlen_t value;
      bit    illegal;
      system_op(SYS_SRET, '0, '0, 1'b1, value, illegal, BASE_PC + 64'h1180);
    end
    flushes.delete();
    if (csr.priv != PRIV_S) fail("SRET with SPP set did not return to S");
    g = group_of(1, BASE_PC + 64'h11C0);
    g.uop[0].fu        = FU_NONE;
    g.uop[0].exc.valid = 1'b1;
    g.uop[0].exc.cause = EXC_INSTR_PAGE;
    send_group(g, tag);
    tick(3);
    expect_flush(FLUSH_TRAP, S_VECTOR, 1'b0, "fetch page fault from S");
    expect_csr(CSR_STVAL, BASE_PC + 64'h11C0, "stval of a fetch page fault");
    expect_csr(CSR_SCAUSE, 64'd12, "scause of a fetch page fault");

    // In M the same cause is never delegated
    to_machine();
    g = group_of(1, BASE_PC + 64'h1200);
    g.uop[0].fu = FU_LD;
    send_group(g, tag);
    finish_slot(tag, 0, EXC_LOAD_PAGE, 1'b1, 64'h4000_0000, 2);
    tick(4);
    expect_flush(FLUSH_TRAP, M_VECTOR, 1'b0, "load page fault in M");
    expect_csr(CSR_MTVAL, 64'h4000_0000, "mtval of a load page fault");
    expect_csr(CSR_MCAUSE, 64'd13, "mcause of a load page fault");
    csr_write(CSR_MEDELEG, '0);
    flushes.delete();
  endtask

  // Translation state: MPRV, satp modes and the refetch that drops younger groups
  task automatic test_translation_state();
    gct_tag_t    tags [2];
    xlen_t       value;
    bit          illegal;
    csr_write(CSR_MSTATUS, MSTATUS_MPP_S | MSTATUS_MPRV);
    if (csr.ls_priv != PRIV_S || csr.priv != PRIV_M) fail("MPRV with MPP = S");
    csr_write(CSR_MSTATUS, MSTATUS_MPRV);
    if (csr.ls_priv != PRIV_U) fail("MPRV with MPP = U");
    // MRET to S clears MPRV
    enter_mode(PRIV_S, MSTATUS_MPRV);
    if (csr.ls_priv != PRIV_S) fail("MRET below M kept MPRV");
    to_machine();
    expect_csr(CSR_MSTATUS, 64'h0000_000A_0000_0800, "MPRV cleared by MRET to S");

    csr_write(CSR_SATP, 64'h9000_8000_0012_3456);
    expect_csr(CSR_SATP, 64'h9000_8000_0012_3456, "satp Sv48");
    if (csr.satp_mode != SATP_MODE_SV48 || csr.satp_asid != 16'h0008 || csr.satp_ppn != 44'h123456)
      fail("satp fields sent");
    csr_write(CSR_SATP, 64'hA000_0000_0000_0001);
    expect_csr(CSR_SATP, 64'h9000_8000_0012_3456, "satp Sv57 write ignored");
    csr_write(CSR_SATP, 64'h0);
    expect_csr(CSR_SATP, 64'h0, "satp Bare");

    // A group behind a satp write never completes: the refetch removes it
    flushes.delete();
    completions.delete();
    send_group(sys_group(SYS_CSRRW, CSR_SATP, 0, BASE_PC + 64'h1300), tags[0]);
    send_group(group_of(2, BASE_PC + 64'h1304), tags[1]);
    finish_slot(tags[1], 0);
    finish_slot(tags[1], 1, EXC_ILLEGAL, 1'b0, '0, 1);
    tick();
    sys_req.valid    = 1'b1;
    sys_req.gct      = tags[0];
    sys_req.op       = SYS_CSRRW;
    sys_req.csr      = CSR_SATP;
    sys_req.operand  = 64'h8000_0000_0000_0042;
    sys_req.rs2_zero = 1'b1;
    tick();
    finish_slot(tags[0], 0);
    tick(6);
    if (completions.size() != 1 || completions[0].gct != tags[0])
      fail("younger group completed behind a satp write");
    expect_flush(FLUSH_REFETCH, BASE_PC + 64'h1304, 1'b0, "refetch after a satp write");
    if (!empty) fail("table not empty after the satp refetch");
    if (csr.satp_mode != SATP_MODE_SV39) fail("satp write not applied");
    csr_write(CSR_SATP, 64'h0);
    completions.delete();
    flushes.delete();
  endtask

  // ==========================================================================
  // INTERRUPTS
  // ==========================================================================
  task automatic expect_trap_cause(xlen_t cause, vaddr_t target, vaddr_t epc, string what);
    expect_flush(FLUSH_TRAP, target, 1'b0, what);
    if (target == S_VECTOR) begin
      expect_csr(CSR_SCAUSE, cause, {what, ": scause"});
      expect_csr(CSR_SEPC, epc, {what, ": sepc"});
    end else begin
      expect_csr(CSR_MCAUSE, cause, {what, ": mcause"});
      expect_csr(CSR_MEPC, epc, {what, ": mepc"});
    end
    flushes.delete();
  endtask

  localparam xlen_t IRQ_FLAG = 64'h8000_0000_0000_0000;

  // Interrupts with nothing in flight restart at the pc after the last group
  task automatic test_interrupt_empty_table();
    gct_tag_t    tag;
    gct_tag_t    younger;
    disp_group_t g;
    csr_write(CSR_MTVEC, M_VECTOR);
    csr_write(CSR_MIE, 64'h8);
    flushes.delete();

    // Plain group: the next pc is its start plus its length
    send_group(group_of(3, BASE_PC + 64'h1400), tag);
    finish_slot(tag, 0);
    finish_slot(tag, 1, EXC_ILLEGAL, 1'b0, '0, 1);
    tick();
    finish_slot(tag, 2);
    tick(4);
    if (!empty) fail("table not empty before the interrupt");
    csr_write(CSR_MSTATUS, MSTATUS_MIE);
    flushes.delete();
    // The CSR op itself leaves the table empty; raise the line after it
    irq_m_soft = 1'b1;
    tick(6);
    irq_m_soft = 1'b0;
    expect_trap_cause(IRQ_FLAG | 64'd3, M_VECTOR, BASE_PC + 64'd4, "interrupt after a CSR op");
    csr_write(CSR_MSTATUS, MSTATUS_MIE);
    flushes.delete();

    // Group ending in a taken branch: the next pc is the target
    g = group_of(2, BASE_PC + 64'h1500);
    g.uop[1].fu = FU_BR;
    send_group(g, tag);
    finish_slot(tag, 0);
    fx_finish[1]         = '0;
    fx_finish[1].valid   = 1'b1;
    fx_finish[1].gct     = tag;
    fx_finish[1].slot    = 2'd1;
    fx_finish[1].taken   = 1'b1;
    fx_finish[1].next_pc = 64'h8000_9000;
    tick(5);
    if (!empty) fail("branch group did not complete");
    expect_no_flush("branch group");
    irq_m_soft = 1'b1;
    tick(4);
    irq_m_soft = 1'b0;
    expect_trap_cause(IRQ_FLAG | 64'd3, M_VECTOR, 64'h8000_9000, "interrupt after a taken branch");

    // A mispredict makes its group the youngest: the next pc is the redirect target
    csr_write(CSR_MSTATUS, MSTATUS_MIE);
    flushes.delete();
    g = group_of(3, BASE_PC + 64'h1600);
    g.uop[0].fu = FU_BR;
    g.br.valid  = 1'b1;
    send_group(g, tag);
    send_group(group_of(1, BASE_PC + 64'h1610), younger);
    redirect.valid  = 1'b1;
    redirect.gct    = tag;
    redirect.slot   = '0;
    redirect.target = 64'h8000_A000;
    finish_slot(tag, 0);
    tick();
    tick(4);
    if (!empty) fail("mispredicted group did not complete");
    expect_no_flush("mispredicted group");
    irq_m_soft = 1'b1;
    tick(4);
    irq_m_soft = 1'b0;
    expect_trap_cause(IRQ_FLAG | 64'd3, M_VECTOR, 64'h8000_A000, "interrupt after a mispredict");
    csr_write(CSR_MIE, 64'h0);
    csr_write(CSR_MSTATUS, 64'h0);
    flushes.delete();
    completions.delete();
  endtask

  // Priority, delegation to S and the enables of each mode
  task automatic test_interrupt_priority();
    gct_tag_t tag;
    csr_write(CSR_MTVEC, M_VECTOR);
    csr_write(CSR_STVEC, S_VECTOR);
    csr_write(CSR_MIDELEG, '1);
    expect_csr(CSR_MIDELEG, 64'h1666, "mideleg holds SSI, STI and SEI, the VS and SGEI bits read one");
    csr_write(CSR_MIE, 64'h1_0AAA);
    expect_csr(CSR_MIE, 64'h1_0AAA, "mie with the bus error enable");
    flushes.delete();

    // In M with MIE off nothing is taken; the S inputs still show in mip
    irq_s_timer = 1'b1;
    irq_s_soft  = 1'b1;
    irq_s_ext   = 1'b1;
    tick(3);
    expect_csr(CSR_MIP, 64'h222, "mip with the three S inputs");
    expect_csr(CSR_SIP, 64'h222, "sip through mideleg");
    expect_no_flush("delegated interrupts in M");

    // In S with SIE off the delegated ones wait; in U they are taken in the
    // order SEI, SSI, STI
    enter_mode(PRIV_S, 64'h0);
    send_group(group_of(1, BASE_PC + 64'h1700), tag);
    finish_slot(tag, 0);
    tick(4);
    expect_no_flush("delegated interrupt in S with SIE off");
    enter_mode(PRIV_U, 64'h0);
    tick(2);
    expect_trap_cause(IRQ_FLAG | 64'd9, S_VECTOR, RETURN_PC, "SEI first");
    irq_s_ext = 1'b0;
    enter_mode(PRIV_U, 64'h0);
    tick(2);
    expect_trap_cause(IRQ_FLAG | 64'd1, S_VECTOR, RETURN_PC, "SSI before STI");
    irq_s_soft = 1'b0;
    enter_mode(PRIV_U, 64'h0);
    tick(2);
    expect_trap_cause(IRQ_FLAG | 64'd5, S_VECTOR, RETURN_PC, "STI");
    irq_s_timer = 1'b0;
    to_machine();
    csr_write(CSR_MSTATUS, 64'h0);

    // Interrupts to M go first, in the order MEI, MSI, MTI, bus error, and
    // in S they are taken whatever MIE says
    csr_write(CSR_MIDELEG, 64'h20);
    flushes.delete();
    irq_s_timer = 1'b1;
    irq_s_ext   = 1'b1;
    irq_m_timer = 1'b1;
    irq_m_soft  = 1'b1;
    irq_m_ext   = 1'b1;
    bus_err     = '{valid: 1'b1, writeback: 1'b1, paddr: 48'h8000_1240};
    tick();
    bus_err     = '0;
    enter_mode(PRIV_S, MSTATUS_SIE);
    tick(2);
    expect_trap_cause(IRQ_FLAG | 64'd11, M_VECTOR, RETURN_PC, "MEI first");
    irq_m_ext = 1'b0;
    enter_mode(PRIV_S, MSTATUS_SIE);
    tick(2);
    expect_trap_cause(IRQ_FLAG | 64'd3, M_VECTOR, RETURN_PC, "MSI second");
    irq_m_soft = 1'b0;
    enter_mode(PRIV_S, MSTATUS_SIE);
    tick(2);
    expect_trap_cause(IRQ_FLAG | 64'd7, M_VECTOR, RETURN_PC, "MTI third");
    irq_m_timer = 1'b0;
    enter_mode(PRIV_S, MSTATUS_SIE);
    tick(2);
    expect_trap_cause(IRQ_FLAG | 64'd16, M_VECTOR, RETURN_PC, "bus error after MTI");
    expect_csr(CSR_MBUSERR, 64'hC000_0000_8000_1240, "bus error record");
    csr_write(CSR_MBUSERR, 64'h0);
    enter_mode(PRIV_S, MSTATUS_SIE);
    tick(2);
    // SEI is not delegated now, so it goes to M ahead of the delegated STI
    expect_trap_cause(IRQ_FLAG | 64'd9, M_VECTOR, RETURN_PC, "SEI to M before STI to S");
    irq_s_ext = 1'b0;
    enter_mode(PRIV_S, MSTATUS_SIE);
    tick(2);
    expect_trap_cause(IRQ_FLAG | 64'd5, S_VECTOR, RETURN_PC, "STI to S");
    irq_s_timer = 1'b0;
    to_machine();
    csr_write(CSR_MIDELEG, '0);
    csr_write(CSR_MIE, '0);
    csr_write(CSR_MSTATUS, 64'h0);
    flushes.delete();
  endtask

  // A set or clear of mip or sip takes only the written S-level bits, never
  // an input that is high at the time
  task automatic set_clear_case(sys_op_e op, logic [11:0] address, xlen_t operand, bit rs1_zero,
                                int source, xlen_t read_value, xlen_t left, string what);
    xlen_t value;
    bit    illegal;
    irq_s_ext   = (source == IRQ_SEI);
    irq_s_timer = (source == IRQ_STI);
    irq_s_soft  = (source == IRQ_SSI);
    tick(3);
    system_op(op, address, operand, rs1_zero, value, illegal);
    if (illegal) fail($sformatf("%s: illegal", what));
    if (value !== read_value) fail($sformatf("%s: read %h, expected %h", what, value, read_value));
    irq_s_ext   = 1'b0;
    irq_s_timer = 1'b0;
    irq_s_soft  = 1'b0;
    tick(3);
    expect_csr(CSR_MIP, left, $sformatf("%s: mip after the input falls", what));
  endtask

  task automatic test_mip_set_clear();
    int          sources[3] = '{IRQ_SEI, IRQ_STI, IRQ_SSI};
    logic [11:0] addresses[2] = '{CSR_MIP, CSR_SIP};
    sys_op_e     ops[2] = '{SYS_CSRRS, SYS_CSRRC};
    xlen_t       pending;
    string       what;
    csr_write(CSR_MSTATUS, 64'h0);
    csr_write(CSR_MIE, 64'h0);
    csr_write(CSR_MIDELEG, 64'h222);

    // A write of zero through each op, each address and each input
    foreach (sources[i]) begin
      pending = 64'h1 << sources[i];
      foreach (addresses[a]) begin
        foreach (ops[o]) begin
          what = $sformatf("%s of csr %03h with zero and input %0d high", ops[o].name(),
                           addresses[a], sources[i]);
          set_clear_case(ops[o], addresses[a], 64'h0, 1'b0, sources[i], pending, 64'h0, what);
        end
      end
      set_clear_case(SYS_CSRRW, CSR_MIP, 64'h0, 1'b0, sources[i], pending, 64'h0,
                     $sformatf("CSRRW of mip with zero and input %0d high", sources[i]));
    end

    // The immediate forms set and clear SSIP beside a high input
    set_clear_case(SYS_CSRRSI, CSR_MIP, 64'h2, 1'b0, IRQ_SEI, 64'h200, 64'h2,
                   "CSRRSI of SSIP with SEI high");
    set_clear_case(SYS_CSRRCI, CSR_MIP, 64'h2, 1'b0, IRQ_STI, 64'h22, 64'h0,
                   "CSRRCI of SSIP with STI high");
    set_clear_case(SYS_CSRRSI, CSR_SIP, 64'h2, 1'b0, IRQ_STI, 64'h20, 64'h2,
                   "CSRRSI of sip.SSIP with STI high");
    set_clear_case(SYS_CSRRC, CSR_SIP, 64'h2, 1'b0, IRQ_SEI, 64'h202, 64'h0,
                   "CSRRC of sip.SSIP with SEI high");

    // A bit software set stays after its own input falls, and clears
    set_clear_case(SYS_CSRRS, CSR_MIP, 64'h200, 1'b0, IRQ_SEI, 64'h200, 64'h200,
                   "CSRRS of SEIP with SEI high");
    set_clear_case(SYS_CSRRS, CSR_MIP, 64'h20, 1'b0, IRQ_SSI, 64'h202, 64'h220,
                   "CSRRS of STIP with SSI high");
    set_clear_case(SYS_CSRRC, CSR_MIP, 64'h220, 1'b0, IRQ_STI, 64'h220, 64'h0,
                   "CSRRC of SEIP and STIP with STI high");

    csr_write(CSR_MIDELEG, 64'h0);
    flushes.delete();
    completions.delete();
  endtask

  // WFI waits for mip & mie, completes first, and a taken interrupt follows it
  task automatic test_wfi();
    gct_tag_t tag;
    xlen_t    value;
    bit       illegal;
    csr_write(CSR_MTVEC, M_VECTOR);
    csr_write(CSR_MIE, 64'h80);
    csr_write(CSR_MSTATUS, 64'h0);
    flushes.delete();
    completions.delete();

    // Globally disabled: WFI waits for the line, then completes without a trap
    system_op(SYS_WFI, '0, '0, 1'b1, value, illegal, BASE_PC + 64'h1800);
    tick(20);
    if (completions.size() != 0) fail("WFI completed with nothing pending");
    irq_m_timer = 1'b1;
    tick(5);
    if (completions.size() != 1) fail("WFI not woken by a pending enabled interrupt");
    expect_no_flush("WFI woken with MIE off");
    irq_m_timer = 1'b0;
    completions.delete();

    // Enabled: WFI completes, then the trap names the instruction after it
    csr_write(CSR_MSTATUS, MSTATUS_MIE);
    flushes.delete();
    system_op(SYS_WFI, '0, '0, 1'b1, value, illegal, BASE_PC + 64'h1840);
    tick(10);
    if (completions.size() != 1 || flushes.size() != 0) fail("WFI did not wait");
    completions.delete();
    irq_m_timer = 1'b1;
    tick(6);
    irq_m_timer = 1'b0;
    if (completions.size() != 1) fail("woken WFI did not complete first");
    expect_trap_cause(IRQ_FLAG | 64'd7, M_VECTOR, BASE_PC + 64'h1844, "interrupt after WFI");

    // A pending line that is not enabled in mie does not wake it
    csr_write(CSR_MSTATUS, 64'h0);
    csr_write(CSR_MIE, 64'h8);
    flushes.delete();
    completions.delete();
    irq_m_timer = 1'b1;
    send_group(sys_group(SYS_WFI, '0, 0, BASE_PC + 64'h1880), tag);
    wait_head(tag);
    sys_req.valid = 1'b1;
    sys_req.gct   = tag;
    sys_req.op    = SYS_WFI;
    tick();
    finish_slot(tag, 0);
    tick(10);
    if (completions.size() != 0) fail("WFI woken by an interrupt disabled in mie");
    irq_m_soft = 1'b1;
    tick(5);
    if (completions.size() != 1) fail("WFI not woken by MSI");
    irq_m_soft  = 1'b0;
    irq_m_timer = 1'b0;
    csr_write(CSR_MIE, '0);
    completions.delete();
    flushes.delete();
  endtask

  // A head group that sent an access which cannot be repeated completes first
  task automatic test_interrupt_side_effect();
    gct_tag_t tag;
    csr_write(CSR_MTVEC, M_VECTOR);
    csr_write(CSR_MIE, 64'h800);
    csr_write(CSR_MSTATUS, MSTATUS_MIE);
    flushes.delete();
    completions.delete();
    send_group(group_of(2, BASE_PC + 64'h1C00), tag);
    side_effect = 1'b1;
    irq_m_ext   = 1'b1;
    tick(6);
    expect_no_flush("interrupt over a head group with a side effect");
    finish_slot(tag, 0);
    finish_slot(tag, 1, EXC_ILLEGAL, 1'b0, '0, 2);
    tick();
    wait_head(gct_next(tag));
    side_effect = 1'b0;
    tick(4);
    irq_m_ext = 1'b0;
    if (completions.size() != 1) fail("group with a side effect did not complete");
    expect_trap_cause(IRQ_FLAG | 64'd11, M_VECTOR, BASE_PC + 64'h1C08, "interrupt after a side effect");
    csr_write(CSR_MIE, '0);
    csr_write(CSR_MSTATUS, 64'h0);
    flushes.delete();
    completions.delete();
  endtask

  // Interrupt between the one-instruction groups of a scalar replay
  task automatic test_interrupt_scalar();
    gct_tag_t tag;
    csr_write(CSR_MTVEC, M_VECTOR);
    csr_write(CSR_MIE, 64'h800);
    csr_write(CSR_MSTATUS, MSTATUS_MIE);
    flushes.delete();
    send_group(group_of(3, BASE_PC + 64'h1900), tag);
    finish_slot(tag, 1, EXC_LOAD_ACCESS, 1'b1, 64'h10, 2);
    tick(4);
    expect_flush(FLUSH_SCALAR, BASE_PC + 64'h1900, 1'b1, "scalar replay");
    // First instruction alone completes, the second is interrupted
    send_group(group_of(1, BASE_PC + 64'h1900), tag);
    finish_slot(tag, 0);
    tick(4);
    send_group(group_of(1, BASE_PC + 64'h1904), tag);
    irq_m_ext = 1'b1;
    tick(4);
    irq_m_ext = 1'b0;
    expect_trap_cause(IRQ_FLAG | 64'd11, M_VECTOR, BASE_PC + 64'h1904, "interrupt in scalar replay");
    csr_write(CSR_MIE, '0);
    csr_write(CSR_MSTATUS, 64'h0);
    flushes.delete();
    completions.delete();
  endtask

  // ==========================================================================
  // FP FLAGS AND BUS ERROR RECORD
  // ==========================================================================
  task automatic test_fflags();
    gct_tag_t    tags [2];
    disp_group_t g;
    csr_write(CSR_MSTATUS, 64'h2000);
    csr_write(CSR_FFLAGS, 64'h0);
    csr_write(CSR_MSTATUS, 64'h2000);
    expect_csr(CSR_MSTATUS, 64'h0000_000A_0000_2000, "FS initial");

    // Flags from a trimmed slot and from a flushed group are dropped
    g = group_of(3, BASE_PC + 64'h1A00);
    g.uop[0].fu = FU_BR;
    g.br.valid  = 1'b1;
    g.uop[1].fu = FU_FMISC;
    g.uop[2].fu = FU_FMISC;
    send_group(g, tags[0]);
    fp_finish        = '0;
    fp_finish.valid  = 1'b1;
    fp_finish.gct    = tags[0];
    fp_finish.slot   = 2'd1;
    fp_finish.fflags = 5'h10;
    redirect.valid   = 1'b1;
    redirect.gct     = tags[0];
    redirect.slot    = '0;
    finish_slot(tags[0], 0);
    tick(5);
    expect_csr(CSR_FFLAGS, 64'h0, "flags of a trimmed slot");
    expect_csr(CSR_MSTATUS, 64'h0000_000A_0000_2000, "FS after a trimmed FP op");

    // Flags accrue in order at completion and set FS dirty
    g = group_of(2, BASE_PC + 64'h1A40);
    g.uop[0].fu = FU_FMISC;
    g.uop[1].fu = FU_FMISC;
    send_group(g, tags[0]);
    fp_finish        = '0;
    fp_finish.valid  = 1'b1;
    fp_finish.gct    = tags[0];
    fp_finish.slot   = 2'd1;
    fp_finish.fflags = 5'h01;
    tick();
    fp_finish        = '0;
    fp_finish.valid  = 1'b1;
    fp_finish.gct    = tags[0];
    fp_finish.slot   = 2'd0;
    fp_finish.fflags = 5'h04;
    tick(4);
    expect_csr(CSR_FFLAGS, 64'h05, "flags at completion");
    expect_csr(CSR_MSTATUS, 64'h8000_000A_0000_6000, "FS dirty after flags");

    // A group removed by a trap leaves no flag
    csr_write(CSR_FFLAGS, 64'h0);
    send_group(group_of(2, BASE_PC + 64'h1A80), tags[0]);
    fp_finish        = '0;
    fp_finish.valid  = 1'b1;
    fp_finish.gct    = tags[0];
    fp_finish.slot   = 2'd1;
    fp_finish.fflags = 5'h08;
    finish_slot(tags[0], 0, EXC_LOAD_ACCESS, 1'b1, '0, 2);
    tick(5);
    expect_csr(CSR_FFLAGS, 64'h0, "flags of a group removed by a trap");

    // FS off makes the FP CSRs illegal
    csr_write(CSR_MSTATUS, 64'h0);
    flushes.delete();
    expect_illegal_op(SYS_CSRRS, CSR_FCSR, PRIV_M, "fcsr with FS off");
    flushes.delete();
    completions.delete();
  endtask

  // Flags of the slots a mispredict trims never reach fflags, whether they
  // finish before, with or after the trim. An older group holds completion
  // until every finish is in. when[k] is the cycle of slot k's finish
  // against the branch's, which carries the mispredict.
  task automatic flag_finish(gct_tag_t tag, int slot, logic [4:0] flags);
    fp_finish        = '0;
    fp_finish.valid  = 1'b1;
    fp_finish.gct    = tag;
    fp_finish.slot   = SLOT_W'(slot);
    fp_finish.fflags = flags;
  endtask

  task automatic trim_flags_case(int branch_slot, bit mispredict, bit flush_all, int when[3],
                                 logic [4:0] flags[3], xlen_t expected, string what);
    gct_tag_t    older;
    gct_tag_t    tag;
    disp_group_t g;
    csr_write(CSR_FFLAGS, 64'h0);
    flushes.delete();
    send_group(group_of(1, BASE_PC + 64'h1B00), older);
    g = group_of(3, BASE_PC + 64'h1B10);
    for (int k = 0; k < 3; k++) g.uop[k].fu = (k == branch_slot) ? FU_BR : FU_FMISC;
    g.br.valid = 1'b1;
    g.br.slot  = SLOT_W'(branch_slot);
    send_group(g, tag);
    for (int c = -3; c <= 3; c++) begin
      for (int k = 0; k < 3; k++) begin
        if (k != branch_slot && when[k] == c) flag_finish(tag, k, flags[k]);
      end
      if (c == 0) begin
        finish_slot(tag, branch_slot);
        if (mispredict) begin
          redirect.valid = 1'b1;
          redirect.gct   = tag;
          redirect.slot  = SLOT_W'(branch_slot);
        end
      end
      tick();
    end
    finish_slot(older, 0, EXC_LOAD_ACCESS, flush_all, '0, 2);
    tick(6);
    expect_csr(CSR_FFLAGS, expected, what);
    flushes.delete();
    completions.delete();
  endtask

  task automatic test_trimmed_flags();
    logic [4:0] flags[3];
    csr_write(CSR_MSTATUS, 64'h2000);

    // Branch in slot 0, slots 1 and 2 trimmed
    flags = '{5'h00, 5'h10, 5'h08};
    trim_flags_case(0, 1'b1, 1'b0, '{0, -2, -1}, flags, 64'h0, "both finish before the trim");
    trim_flags_case(0, 1'b1, 1'b0, '{0, -1, -2}, flags, 64'h0, "both before, slot 2 first");
    trim_flags_case(0, 1'b1, 1'b0, '{0, -1, 0}, flags, 64'h0, "one before, one with the trim");
    trim_flags_case(0, 1'b1, 1'b0, '{0, 0, 2}, flags, 64'h0, "one with the trim, one after");
    trim_flags_case(0, 1'b1, 1'b0, '{0, 1, 2}, flags, 64'h0, "both after the trim");
    trim_flags_case(0, 1'b1, 1'b0, '{0, 2, -3}, flags, 64'h0, "one before, one after");
    trim_flags_case(0, 1'b0, 1'b0, '{0, -1, 1}, flags, 64'h18, "no mispredict keeps both");

    // Branch in slot 1: slot 0 stays, slot 2 is trimmed
    flags = '{5'h01, 5'h00, 5'h10};
    trim_flags_case(1, 1'b1, 1'b0, '{-2, 0, -1}, flags, 64'h01, "slot 2 before the trim");
    trim_flags_case(1, 1'b1, 1'b0, '{1, 0, -1}, flags, 64'h01, "slot 0 after, slot 2 before");
    trim_flags_case(1, 1'b1, 1'b0, '{0, 0, 1}, flags, 64'h01, "slot 0 with, slot 2 after");

    // Branch in slot 2 trims nothing
    flags = '{5'h04, 5'h02, 5'h00};
    trim_flags_case(2, 1'b1, 1'b0, '{-2, -1, 0}, flags, 64'h06, "last-slot branch, before");
    trim_flags_case(2, 1'b1, 1'b0, '{1, 2, 0}, flags, 64'h06, "last-slot branch, after");

    // The older group traps and the whole branch group is flushed
    flags = '{5'h00, 5'h10, 5'h08};
    trim_flags_case(0, 1'b1, 1'b1, '{0, -2, -1}, flags, 64'h0, "trim, then a flush");
    trim_flags_case(0, 1'b0, 1'b1, '{0, -2, 1}, flags, 64'h0, "flush with no trim");
    flags = '{5'h01, 5'h00, 5'h04};
    trim_flags_case(1, 1'b0, 1'b1, '{-1, 0, -2}, flags, 64'h0, "flush of kept slots");

    // A group in a flushed group's entry starts with no flag
    trim_flags_case(2, 1'b0, 1'b0, '{-1, -2, 0}, '{5'h00, 5'h00, 5'h00}, 64'h0,
                    "entries reused after the flush");

    csr_write(CSR_MSTATUS, 64'h0);
    flushes.delete();
    completions.delete();
  endtask

  task automatic test_bus_error();
    xlen_t value;
    bit    illegal;
    expect_csr(CSR_MBUSERR, 64'h0, "no bus error after reset");
    // First record kept, a second one dropped until the clear
    bus_err = '{valid: 1'b1, writeback: 1'b0, paddr: 48'h8123_4560};
    tick();
    bus_err = '{valid: 1'b1, writeback: 1'b1, paddr: 48'h8000_0040};
    tick();
    bus_err = '0;
    expect_csr(CSR_MBUSERR, 64'h8000_0000_8123_4560, "first bus error kept");
    expect_csr(CSR_MIP, 64'h1_0000, "bus error pending in mip");
    csr_write(CSR_MIP, 64'h0);
    expect_csr(CSR_MIP, 64'h1_0000, "mip bit 16 is read-only");
    csr_write(CSR_MBUSERR, 64'h1234);
    expect_csr(CSR_MBUSERR, 64'h0, "record cleared by a write");
    expect_csr(CSR_MIP, 64'h0, "bus error interrupt cleared");
    // A record that arrives in the cycle of the read survives the clear
    bus_err = '{valid: 1'b1, writeback: 1'b1, paddr: 48'hFFFF_FFFF_FFC0};
    system_op(SYS_CSRRW, CSR_MBUSERR, 64'h0, 1'b0, value, illegal);
    bus_err = '0;
    expect_csr(CSR_MBUSERR, 64'hC000_FFFF_FFFF_FFC0, "record arriving at the read");
    csr_write(CSR_MBUSERR, 64'h0);
    // Never delegated, and only M reaches the register
    csr_write(CSR_MIDELEG, 64'h1_0000);
    expect_csr(CSR_MIDELEG, 64'h1444, "bus error not delegable");
    enter_mode(PRIV_S, 64'h0);
    expect_illegal_op(SYS_CSRRS, CSR_MBUSERR, PRIV_M, "mbuserr from S");
    csr_write(CSR_MSTATUS, 64'h0);
    flushes.delete();
    completions.delete();
  endtask

  // ==========================================================================
  // HYPERVISOR
  // ==========================================================================
  // Expected values are those of the reference simulator with the hypervisor
  // extension and of the hypervisor chapter of the privileged architecture.
  localparam xlen_t MSTATUS_MPV  = 64'h80_0000_0000;
  localparam xlen_t HSTATUS_SPV  = 64'h80;
  localparam xlen_t HSTATUS_SPVP = 64'h100;
  localparam xlen_t HSTATUS_VTSR = 64'h40_0000;
  localparam vaddr_t VS_VECTOR   = 64'h8000_7000;

  // MMU model for the fences that hgatp and vsatp writes send
  bit auto_sfence_done;

  always @(negedge clk) begin
    if (auto_sfence_done) sfence_done <= sfence.valid;
  end

  // One system op at the head with its virtual-instruction verdict
  task automatic hyp_op(sys_op_e op, logic [11:0] address, xlen_t operand, bit rs1_zero,
                        output xlen_t rdata, output bit illegal, output bit virt_instr);
    gct_tag_t tag;
    send_group(sys_group(op, address, 5, BASE_PC + 64'h1C00), tag);
    wait_head(tag);
    sys_req.valid    = 1'b1;
    sys_req.gct      = tag;
    sys_req.op       = op;
    sys_req.csr      = address;
    sys_req.operand  = operand;
    sys_req.rs1_zero = rs1_zero;
    sys_req.rs2_zero = 1'b1;
    #1;
    rdata      = sys_resp.rdata;
    illegal    = sys_resp.illegal;
    virt_instr = sys_resp.virt_instr;
    @(negedge clk);
    idle();
    finish_slot(tag, 0, EXC_ILLEGAL, illegal);
    tick(6);
  endtask

  task automatic expect_virtual_op(sys_op_e op, logic [11:0] address, bit expect_virtual,
                                   string what);
    xlen_t value;
    bit    illegal;
    bit    virt_instr;
    hyp_op(op, address, '0, 1'b1, value, illegal, virt_instr);
    if (!illegal || virt_instr != expect_virtual) begin
      fail($sformatf("%s: illegal %0d virtual %0d", what, illegal, virt_instr));
    end
    flushes.delete();
  endtask

  task automatic enter_guest(priv_e priv);
    enter_mode(priv, MSTATUS_MPV);
    if (flushes.size() == 0 && (!csr.virt || csr.priv != priv)) begin
      fail($sformatf("mret with MPV to %s", priv.name()));
    end
  endtask

  task automatic test_hypervisor_warl();
    csr_write(CSR_HSTATUS, '1);
    expect_csr(CSR_HSTATUS, 64'h2_0070_03C0, "hstatus mask");
    csr_write(CSR_HSTATUS, '0);
    expect_csr(CSR_HSTATUS, 64'h2_0000_0000, "hstatus VSXL");
    csr_write(CSR_HEDELEG, '1);
    expect_csr(CSR_HEDELEG, 64'hC_B1FF, "hedeleg mask");
    csr_write(CSR_HEDELEG, '0);
    csr_write(CSR_HIE, '1);
    expect_csr(CSR_HIE, 64'h1444, "hie mask");
    expect_csr(CSR_MIE, 64'h1444, "hie bits in mie");
    csr_write(CSR_MIE, '0);
    csr_write(CSR_HGATP, '1);
    expect_csr(CSR_HGATP, 64'h03FF_FFFF_FFFF_FFFC, "hgatp with a mode not built");
    csr_write(CSR_HGATP, 64'h9000_0000_0000_0123);
    expect_csr(CSR_HGATP, 64'h9000_0000_0000_0120, "hgatp Sv48x4");
    if (csr.hgatp_mode != HGATP_MODE_SV48X4) fail("hgatp mode not sent");
    csr_write(CSR_HGATP, '0);
    csr_write(CSR_VSATP, '1);
    expect_csr(CSR_VSATP, 64'h0FFF_FFFF_FFFF_FFFF, "vsatp with a mode not built");
    csr_write(CSR_VSATP, '0);
    csr_write(CSR_VSSTATUS, '1);
    expect_csr(CSR_VSSTATUS, 64'h8000_0002_000C_6122, "vsstatus mask");
    csr_write(CSR_VSSTATUS, '0);
    csr_write(CSR_VSTVEC, '1);
    expect_csr(CSR_VSTVEC, 64'hFFFF_FFFF_FFFF_FFFD, "vstvec mode");
    csr_write(CSR_VSEPC, '1);
    expect_csr(CSR_VSEPC, 64'hFFFF_FFFF_FFFF_FFFE, "vsepc bit 0");
    csr_write(CSR_HENVCFG, '1);
    expect_csr(CSR_HENVCFG, 64'h0, "henvcfg");
    csr_write(CSR_MTINST, '1);
    expect_csr(CSR_MTINST, '1, "mtinst");
    csr_write(CSR_MSTATUS, '1);
    expect_csr(CSR_MSTATUS, 64'h8000_00CA_007E_79AA, "mstatus with MPV and GVA");
    csr_write(CSR_MSTATUS, 64'h1000);
    expect_csr(CSR_MSTATUS, 64'hA_0000_0000, "mstatus MPP of 2 becomes U");

    // VS interrupt bits through hvip, hip, vsip and mip
    csr_write(CSR_HIDELEG, '1);
    expect_csr(CSR_HIDELEG, 64'h444, "hideleg mask");
    csr_write(CSR_HVIP, '1);
    expect_csr(CSR_HVIP, 64'h444, "hvip mask");
    expect_csr(CSR_HIP, 64'h444, "hip from hvip");
    expect_csr(CSR_VSIP, 64'h222, "vsip from hvip");
    expect_csr(CSR_MIP, 64'h444, "mip from hvip");
    csr_write(CSR_MIP, 64'h0);
    expect_csr(CSR_HVIP, 64'h440, "mip write clears VSSIP only");
    csr_write(CSR_HVIP, 64'h0);
    csr_write(CSR_VSIP, 64'h2);
    expect_csr(CSR_HVIP, 64'h4, "vsip write of SSIP");
    csr_write(CSR_HVIP, 64'h0);
    csr_write(CSR_HIDELEG, 64'h0);
    csr_write(CSR_MSTATUS, 64'h0);
    flushes.delete();
  endtask

  task automatic test_hypervisor_access();
    xlen_t value;
    bit    illegal;
    bit    virt_instr;

    csr_write(CSR_MTVEC, M_VECTOR);
    csr_write(CSR_MEDELEG, '0);
    csr_write(CSR_MCOUNTEREN, 64'h7);
    csr_write(CSR_VSSTATUS, 64'h4_0000);
    csr_write(CSR_VSSCRATCH, 64'h55);
    flushes.delete();

    // Supervisor addresses reach the VS CSRs
    enter_guest(PRIV_S);
    hyp_op(SYS_CSRRS, CSR_SSTATUS, '0, 1'b1, value, illegal, virt_instr);
    if (illegal || value != 64'h2_0004_0000) fail($sformatf("sstatus in VS reads %h", value));
    hyp_op(SYS_CSRRS, CSR_SSCRATCH, '0, 1'b1, value, illegal, virt_instr);
    if (illegal || value != 64'h55) fail("sscratch in VS is not vsscratch");
    if (csr.vs_sum != 1'b1 || csr.sum != 1'b0) fail("vsstatus.SUM not sent");

    // Hypervisor and VS addresses and counters without hcounteren
    expect_virtual_op(SYS_CSRRS, CSR_HSTATUS, 1'b1, "hstatus in VS");
    enter_guest(PRIV_S);
    expect_virtual_op(SYS_CSRRS, CSR_VSSTATUS, 1'b1, "vsstatus in VS");
    enter_guest(PRIV_S);
    expect_virtual_op(SYS_CSRRS, CSR_MSTATUS, 1'b0, "mstatus in VS");
    enter_guest(PRIV_S);
    expect_virtual_op(SYS_CSRRS, CSR_CYCLE, 1'b1, "cycle in VS without hcounteren");
    enter_guest(PRIV_S);
    expect_virtual_op(SYS_CSRRW, CSR_HGEIP, 1'b0, "hgeip write in VS");
    enter_guest(PRIV_S);
    expect_virtual_op(SYS_CSRRS, CSR_FCSR, 1'b0, "fcsr in VS with vsstatus.FS off");
    enter_guest(PRIV_S);
    expect_virtual_op(SYS_MRET, '0, 1'b0, "MRET in VS");

    // The trap to M keeps the guest state
    if (csr.virt || csr.priv != PRIV_M) fail("trap from VS did not enter M");
    expect_csr(CSR_MCAUSE, 64'd2, "mcause of MRET in VS");
    expect_csr(CSR_MSTATUS, 64'h80_0000_0800 | 64'hA_0000_0000, "MPV and MPP after a trap from VS");

    // VU: supervisor CSRs, SRET, WFI and scounteren
    csr_write(CSR_HCOUNTEREN, 64'h7);
    enter_guest(PRIV_U);
    expect_virtual_op(SYS_CSRRS, CSR_SSTATUS, 1'b1, "sstatus in VU");
    enter_guest(PRIV_U);
    expect_virtual_op(SYS_CSRRS, CSR_CYCLE, 1'b1, "cycle in VU without scounteren");
    enter_guest(PRIV_U);
    expect_virtual_op(SYS_SRET, '0, 1'b1, "SRET in VU");
    enter_guest(PRIV_U);
    expect_virtual_op(SYS_WFI, '0, 1'b1, "WFI in VU");
    enter_mode(PRIV_U, MSTATUS_MPV | MSTATUS_TW);
    expect_virtual_op(SYS_WFI, '0, 1'b0, "WFI in VU with TW");

    // VS: VTSR, HFENCE
    csr_write(CSR_HSTATUS, HSTATUS_VTSR);
    enter_guest(PRIV_S);
    expect_virtual_op(SYS_SRET, '0, 1'b1, "SRET in VS with VTSR");
    csr_write(CSR_HSTATUS, '0);
    enter_guest(PRIV_S);
    expect_virtual_op(SYS_HFENCE_GVMA, '0, 1'b1, "HFENCE.GVMA in VS");
    enter_mode(PRIV_U, '0);
    expect_virtual_op(SYS_HFENCE_VVMA, '0, 1'b0, "HFENCE.VVMA in U");

    // ECALL from VS is cause 10
    enter_guest(PRIV_S);
    hyp_op(SYS_ECALL, '0, '0, 1'b1, value, illegal, virt_instr);
    expect_csr(CSR_MCAUSE, 64'd10, "ECALL from VS");
    csr_write(CSR_HCOUNTEREN, '0);
    csr_write(CSR_VSSTATUS, '0);
    flushes.delete();
  endtask

  task automatic test_hypervisor_traps();
    gct_tag_t    tag;
    disp_group_t g;
    xlen_t       value;
    bit          illegal;
    bit          virt_instr;
    finish_t     f;

    csr_write(CSR_MTVEC, M_VECTOR);
    csr_write(CSR_STVEC, S_VECTOR);
    csr_write(CSR_VSTVEC, VS_VECTOR);
    csr_write(CSR_MEDELEG, (64'h1 << 22) | (64'h1 << 21) | (64'h1 << 10) | 64'h4);
    csr_write(CSR_HEDELEG, 64'h4);
    flushes.delete();

    // ECALL from VS goes to HS with SPV and SPVP
    enter_guest(PRIV_S);
    hyp_op(SYS_ECALL, '0, '0, 1'b1, value, illegal, virt_instr);
    expect_flush(FLUSH_TRAP, S_VECTOR, 1'b0, "ECALL from VS to HS");
    if (csr.virt || csr.priv != PRIV_S) fail("ECALL from VS did not enter HS");
    expect_csr(CSR_SCAUSE, 64'd10, "scause of ECALL from VS");
    expect_csr(CSR_HSTATUS, 64'h2_0000_0000 | HSTATUS_SPV | HSTATUS_SPVP, "hstatus after VS trap");

    // SRET in HS with SPV returns to VS and clears SPV
    csr_write(CSR_SEPC, RETURN_PC);
    flushes.delete();
    hyp_op(SYS_SRET, '0, '0, 1'b1, value, illegal, virt_instr);
    if (!csr.virt || csr.priv != PRIV_S) fail("SRET with SPV did not enter VS");
    flushes.delete();
    if (u_dut.u_csr.spv) fail("SRET did not clear SPV");

    // Illegal instruction in VS goes to VS through hedeleg
    hyp_op(SYS_CSRRS, CSR_MSTATUS, '0, 1'b1, value, illegal, virt_instr);
    expect_flush(FLUSH_TRAP, VS_VECTOR, 1'b0, "illegal instruction to VS");
    if (!csr.virt || csr.priv != PRIV_S) fail("illegal instruction did not stay in VS");
    hyp_op(SYS_CSRRS, CSR_SCAUSE, '0, 1'b1, value, illegal, virt_instr);
    if (value != 64'd2) fail($sformatf("vscause %h", value));
    hyp_op(SYS_CSRRS, CSR_STVAL, '0, 1'b1, value, illegal, virt_instr);
    if (value != 64'h3000_22F3) fail($sformatf("vstval %h", value));
    flushes.delete();

    // A guest-page fault from VU to HS with its trap values; SPVP records U
    to_machine();
    csr_write(CSR_HSTATUS, HSTATUS_SPVP);
    enter_guest(PRIV_U);
    g = group_of(1, BASE_PC + 64'h680);
    send_group(g, tag);
    f                    = '0;
    f.valid              = 1'b1;
    f.gct                = tag;
    f.exc.valid          = 1'b1;
    f.exc.cause          = EXC_LOAD_GUEST_PAGE;
    f.tval               = 64'h1234_5678;
    f.htrap.gva          = 1'b1;
    f.htrap.pte_read     = 1'b1;
    f.htrap.gpa_shift    = 64'h20_0040;
    ls_finish[0]         = f;
    tick(4);
    expect_flush(FLUSH_TRAP, S_VECTOR, 1'b0, "guest-page fault to HS");
    expect_csr(CSR_STVAL, 64'h1234_5678, "stval of a guest-page fault");
    expect_csr(CSR_HTVAL, 64'h20_0040, "htval");
    expect_csr(CSR_HTINST, 64'h3000, "htinst of a fault on a PTE read");
    expect_csr(CSR_HSTATUS, 64'h2_0000_0000 | HSTATUS_SPV | 64'h40, "hstatus with GVA, SPVP of U");

    // The same fault to M writes mtval2, mtinst and GVA
    to_machine();
    csr_write(CSR_MEDELEG, '0);
    enter_guest(PRIV_S);
    send_group(g, tag);
    f.gct             = tag;
    f.htrap.pte_read  = 1'b0;
    ls_finish[1]      = f;
    tick(4);
    expect_flush(FLUSH_TRAP, M_VECTOR, 1'b0, "guest-page fault to M");
    expect_csr(CSR_MTVAL2, 64'h20_0040, "mtval2");
    expect_csr(CSR_MTINST, 64'h0, "mtinst");
    expect_csr(CSR_MSTATUS, 64'hC0_0000_0800 | 64'hA_0000_0000, "mstatus with MPV and GVA");

    // MRET with MPP = M and MPV set stays out of V
    csr_write(CSR_MEPC, RETURN_PC);
    csr_write(CSR_MSTATUS, MSTATUS_MPV | 64'h1800);
    flushes.delete();
    hyp_op(SYS_MRET, '0, '0, 1'b1, value, illegal, virt_instr);
    if (csr.virt || csr.priv != PRIV_M) fail("MRET with MPP = M entered V=1");
    csr_write(CSR_MSTATUS, MSTATUS_MPRV | MSTATUS_MPV | 64'h1800);
    if (csr.ls_virt) fail("MPRV with MPP = M took MPV");
    csr_write(CSR_MSTATUS, MSTATUS_MPRV | MSTATUS_MPV | MSTATUS_MPP_S);
    if (!csr.ls_virt || csr.ls_priv != PRIV_S) fail("MPRV with MPV and MPP = S");
    csr_write(CSR_MSTATUS, '0);
    csr_write(CSR_HSTATUS, '0);
    csr_write(CSR_HEDELEG, '0);
    flushes.delete();
  endtask

  task automatic test_hypervisor_interrupts();
    xlen_t value;
    bit    illegal;
    bit    virt_instr;

    csr_write(CSR_MTVEC, M_VECTOR);
    csr_write(CSR_STVEC, S_VECTOR);
    csr_write(CSR_VSTVEC, VS_VECTOR | 64'h1);
    csr_write(CSR_HIDELEG, 64'h4);
    csr_write(CSR_MIE, 64'h4);
    csr_write(CSR_VSSTATUS, 64'h2);
    flushes.delete();

    // VSSI delegated to VS with vsstatus.SIE: taken with code 1
    csr_write(CSR_HVIP, 64'h4);
    flushes.delete();
    enter_guest(PRIV_S);
    tick(4);
    expect_flush(FLUSH_TRAP, VS_VECTOR + 64'd4, 1'b0, "VSSI taken in VS");
    if (!csr.virt || csr.priv != PRIV_S) fail("VSSI left VS");
    hyp_op(SYS_CSRRS, CSR_SCAUSE, '0, 1'b1, value, illegal, virt_instr);
    if (value != 64'h8000_0000_0000_0001) fail($sformatf("vscause of VSSI %h", value));
    flushes.delete();

    // Not delegated by hideleg: taken in HS with code 2 whatever sstatus.SIE
    to_machine();
    csr_write(CSR_HIDELEG, 64'h0);
    flushes.delete();
    enter_guest(PRIV_U);
    tick(4);
    expect_flush(FLUSH_TRAP, S_VECTOR, 1'b0, "VSSI taken in HS");
    if (csr.virt || csr.priv != PRIV_S) fail("VSSI did not enter HS");
    expect_csr(CSR_SCAUSE, 64'h8000_0000_0000_0002, "scause of VSSI in HS");
    to_machine();
    csr_write(CSR_HVIP, 64'h0);
    csr_write(CSR_MIE, 64'h0);
    csr_write(CSR_VSSTATUS, 64'h0);
    flushes.delete();
  endtask

  task automatic test_hypervisor_fences();
    gct_tag_t tag;
    int       guard;

    // A vsatp write from Bare to Sv39 fences every VMID before its refetch
    completions.delete();
    send_group(sys_group(SYS_CSRRW, CSR_VSATP, 5, BASE_PC + 64'hB00), tag);
    wait_head(tag);
    sys_req.valid    = 1'b1;
    sys_req.gct      = tag;
    sys_req.op       = SYS_CSRRW;
    sys_req.csr      = CSR_VSATP;
    sys_req.operand  = 64'h8000_0000_0000_1000;
    sys_req.rs1_zero = 1'b0;
    sys_req.rs2_zero = 1'b1;
    @(negedge clk);
    idle();
    finish_slot(tag, 0);
    guard = 0;
    while (!sfence.valid && guard < 20) begin
      @(negedge clk);
      guard++;
    end
    if (!sfence.valid || sfence.kind != SFENCE_GSTAGE || sfence.has_vmid || sfence.has_addr)
      fail("vsatp write to Sv39: no G-stage fence of every VMID");
    tick(3);
    if (completions.size() != 0) fail("vsatp write completed before the fence was done");
    sfence_done = 1'b1;
    tick();
    sfence_done = 1'b0;
    tick(4);
    if (completions.size() != 1) fail("vsatp write did not complete");
    expect_flush(FLUSH_REFETCH, BASE_PC + 64'hB04, 1'b0, "vsatp write refetch");
    completions.delete();

    // SFENCE.VMA in VS is a guest fence of the current VMID
    auto_sfence_done = 1'b1;
    csr_write(CSR_HGATP, 64'h8001_2000_0000_0000);
    auto_sfence_done = 1'b0;
    tick(2);
    flushes.delete();
    enter_guest(PRIV_S);
    send_group(sys_group(SYS_SFENCE_VMA, '0, 0, BASE_PC + 64'hB40), tag);
    wait_head(tag);
    sys_req.valid    = 1'b1;
    sys_req.gct      = tag;
    sys_req.op       = SYS_SFENCE_VMA;
    sys_req.rs1_zero = 1'b1;
    sys_req.rs2_zero = 1'b1;
    @(negedge clk);
    idle();
    finish_slot(tag, 0);
    guard = 0;
    while (!sfence.valid && guard < 20) begin
      @(negedge clk);
      guard++;
    end
    if (!sfence.valid || sfence.kind != SFENCE_GUEST || sfence.vmid != 14'h12)
      fail("SFENCE.VMA in VS: no guest fence of VMID 0x12");
    sfence_done = 1'b1;
    tick();
    sfence_done = 1'b0;
    tick(4);
    flushes.delete();
    completions.delete();

    // HFENCE.GVMA in HS with rs2 names its VMID
    enter_mode(PRIV_S, '0);
    send_group(sys_group(SYS_HFENCE_GVMA, '0, 0, BASE_PC + 64'hB80), tag);
    wait_head(tag);
    sys_req.valid    = 1'b1;
    sys_req.gct      = tag;
    sys_req.op       = SYS_HFENCE_GVMA;
    sys_req.rs1_zero = 1'b1;
    sys_req.rs2_zero = 1'b0;
    sys_req.operand2 = 64'h7;
    @(negedge clk);
    idle();
    finish_slot(tag, 0);
    guard = 0;
    while (!sfence.valid && guard < 20) begin
      @(negedge clk);
      guard++;
    end
    if (!sfence.valid || sfence.kind != SFENCE_GSTAGE || !sfence.has_vmid || sfence.vmid != 14'h7)
      fail("HFENCE.GVMA: no G-stage fence of VMID 7");
    sfence_done = 1'b1;
    tick();
    sfence_done = 1'b0;
    tick(4);
    flushes.delete();
    completions.delete();
    to_machine();
    auto_sfence_done = 1'b1;
    csr_write(CSR_HGATP, '0);
    csr_write(CSR_VSATP, '0);
    auto_sfence_done = 1'b0;
    flushes.delete();
  endtask

  task automatic test_reset_in_traffic();
    gct_tag_t tag;
    send_group(group_of(3, BASE_PC + 64'hC00), tag);
    rst_n = 1'b0;
    #3;
    rst_n = 1'b1;
    completions.delete();
    flushes.delete();
    if (free != GCT_IDX_W'(GCT_DEPTH) || !empty || csr.priv != PRIV_M) fail("state after reset");
    // A group in the first cycle after reset
    send_group(group_of(1, BASE_PC + 64'hD00), tag);
    finish_slot(tag, 0);
    tick(3);
    if (completions.size() != 1 || completions[0].start_pc != BASE_PC + 64'hD00)
      fail("first group after reset");
    completions.delete();
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    errors      = 0;
    cycle       = 0;
    irq_m_ext   = 1'b0;
    irq_s_ext   = 1'b0;
    irq_m_timer = 1'b0;
    irq_m_soft  = 1'b0;
    irq_s_timer = 1'b0;
    irq_s_soft  = 1'b0;
    bus_err     = '0;
    time_value  = 64'd1000;
    sq_empty    = 1'b1;
    side_effect = 1'b0;
    mmu_rdata   = '0;
    sfence_done = 1'b0;
    fence_i_done = 1'b0;
    idle();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if (free != GCT_IDX_W'(GCT_DEPTH) || !empty) fail("reset counts");
    // No interrupt line is up and the reserved bits of mip read as zero
    expect_csr(CSR_MIP, 64'h0, "mip after reset");

    test_in_order();
    test_mispredict();
    test_full_table();
    test_scalar_flush();
    test_order_flush();
    test_trap_and_return();
    test_delegation();
    test_decode_exception();
    test_fences();
    test_csr_warl();
    test_interrupt();
    test_mstatus_traps();
    test_page_fault_delegation();
    test_translation_state();
    test_interrupt_empty_table();
    test_interrupt_priority();
    test_mip_set_clear();
    test_wfi();
    test_interrupt_scalar();
    test_interrupt_side_effect();
    test_fflags();
    test_trimmed_flags();
    test_bus_error();
    auto_sfence_done = 1'b1;
    test_hypervisor_warl();
    test_hypervisor_access();
    test_hypervisor_traps();
    test_hypervisor_interrupts();
    auto_sfence_done = 1'b0;
    test_hypervisor_fences();
    test_reset_in_traffic();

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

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
    .time_i                 (time_value),
    .idu_dispatch_i         (dispatch),
    .map_rename_i           (rename),
    .gct_idu_free_o         (free),
    .gct_idu_empty_o        (empty),
    .gct_map_tail_o         (tail),
    .gct_head_o             (head),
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
    .gct_complete_o         (complete),
    .gct_flush_o            (flush),
    .gct_csr_o              (csr)
  );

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
    expect_csr(CSR_MISA, 64'h8000_0000_0014_112D, "misa");
    expect_csr(CSR_MHARTID, 64'd5, "mhartid");
    csr_write(CSR_SATP, 64'h5000_0000_0000_1234);
    expect_csr(CSR_SATP, 64'h0, "satp with an unsupported mode");
    csr_write(CSR_SATP, 64'h8001_2000_0000_1234);
    expect_csr(CSR_SATP, 64'h8001_2000_0000_1234, "satp Sv39");
    if (csr.satp_mode != SATP_MODE_SV39) fail("satp mode not sent");
    csr_write(CSR_MEDELEG, '1);
    expect_csr(CSR_MEDELEG, 64'hB3FF, "medeleg mask");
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

    // A serializer at the head completes before the interrupt is taken
    csr_write(CSR_MSTATUS, 64'h8);
    flushes.delete();
    irq_m_timer = 1'b1;
    system_op(SYS_CSRRS, CSR_MSCRATCH, '0, 1'b1, value, illegal, BASE_PC + 64'hB40);
    if (flushes.size() != 0) fail("interrupt taken over a serializer");
    send_group(group_of(1, BASE_PC + 64'hB44), tag);
    tick(5);
    irq_m_timer = 1'b0;
    expect_flush(FLUSH_TRAP, 64'h8000_4000 + 64'd28, 1'b0, "interrupt after a serializer");
    expect_csr(CSR_MEPC, BASE_PC + 64'hB44, "epc after a serializer");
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

// Directed testbench of the nested walks: Sv39 under Sv39x4, Sv48 under Sv48x4 and their faults.
module tb_mmu_nested;

  import enc_pkg::*;
  import enc_mmu_pkg::*;

  // ==========================================================================
  // CLOCK AND RESET
  // ==========================================================================
  logic clk;
  logic rst_n;
  int   errors;
  int   checks;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Watchdog
  initial begin
    #2000000;
    $display("tb: watchdog");
    $display("TEST FAILED");
    $finish;
  end

  // ==========================================================================
  // DUT
  // ==========================================================================
  csr_state_t                                   csr;
  fence_op_t                                    fence;
  logic                                         fence_busy;
  logic                                         fence_kill;
  logic                                         walkers_idle;
  logic       [NUM_LS_PIPES-1:0]                ls_miss;
  miss_req_t  [NUM_LS_PIPES-1:0]                ls_req;
  itlb_req_t                                    itlb_req;
  pmp_cfg_t   [     NUM_PMP-1:0]                pmp_cfg;
  logic       [     NUM_PMP-1:0][PMP_ADDR_W-1:0] pmp_addr;
  logic       [     NUM_PMP-1:0][PMP_ADDR_W-1:0] pmp_ignore;
  walk_req_t                                    walk_req;
  walk_resp_t                                   walk_resp;
  logic                                         fill_valid;
  result_e                                      fill_result;
  leaf_t                                        fill_leaf;
  gfault_t                                      fill_gfault;
  logic       [   NUM_SLOTS-1:0]                fill_slots;
  vaddr_t                                       fill_vaddr;

  enc_mmu_miss dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .gct_csr_i           (csr),
    .fence_i             (fence),
    .fence_busy_i        (fence_busy),
    .fence_kill_i        (fence_kill),
    .l2_sweep_read_i     (1'b0),
    .l2_sweep_set_i      ('0),
    .walkers_idle_o      (walkers_idle),
    .ls_miss_i           (ls_miss),
    .ls_miss_req_i       (ls_req),
    .ifu_mmu_itlb_req_i  (itlb_req),
    .pmp_cfg_i           (pmp_cfg),
    .pmp_addr_i          (pmp_addr),
    .pmp_ignore_i        (pmp_ignore),
    .mmu_lsu_walk_req_o  (walk_req),
    .lsu_mmu_walk_ready_i(1'b1),
    .lsu_mmu_walk_resp_i (walk_resp),
    .fill_valid_o        (fill_valid),
    .fill_result_o       (fill_result),
    .fill_leaf_o         (fill_leaf),
    .fill_gfault_o       (fill_gfault),
    .fill_slots_o        (fill_slots),
    .fill_vaddr_o        (fill_vaddr)
  );

  // One PMP entry lets S mode read everything
  initial begin
    pmp_cfg    = '0;
    pmp_addr   = '0;
    pmp_ignore = '0;
    pmp_cfg[0] = '{lock: 1'b0, reserved: 2'b00, mode: PMP_NAPOT, x: 1'b1, w: 1'b1, r: 1'b1};
    pmp_addr[0] = '1;
    pmp_ignore[0] = '1;
  end

  // ==========================================================================
  // MEMORY AND PTE READS
  // ==========================================================================
  // Doublewords by physical address, answered two cycles after the grant
  localparam longint unsigned PTE_V = 64'h01;
  localparam longint unsigned PTE_R = 64'h02;
  localparam longint unsigned PTE_W = 64'h04;
  localparam longint unsigned PTE_X = 64'h08;
  localparam longint unsigned PTE_U = 64'h10;
  localparam longint unsigned PTE_A = 64'h40;
  localparam longint unsigned PTE_D = 64'h80;
  localparam longint unsigned LEAF_RWX = PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D;

  longint unsigned mem[longint unsigned];
  int              reads;
  logic      [2:0] pend_valid;
  walk_resp_t [2:0] pend;

  function automatic longint unsigned read_mem(longint unsigned pa);
    if (mem.exists(pa)) begin
      return mem[pa];
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    walk_resp <= pend[0];
    walk_resp.valid <= pend_valid[0];
    pend[0] <= pend[1];
    pend_valid[0] <= pend_valid[1];
    pend_valid[1] <= 1'b0;
    if (walk_req.valid) begin
      reads <= reads + 1;
      pend_valid[1] <= 1'b1;
      pend[1].valid <= 1'b1;
      pend[1].id <= walk_req.id;
      pend[1].err <= 1'b0;
      pend[1].data <= read_mem(64'(walk_req.paddr));
    end
  end

  // ==========================================================================
  // TABLE BUILDING
  // ==========================================================================
  longint unsigned next_page;
  longint unsigned groot;  // hgatp root, 16 KiB
  int              glevels;

  function automatic longint unsigned alloc_page();
    longint unsigned page;
    page = next_page;
    next_page += 64'h1000;
    return page;
  endfunction

  function automatic longint unsigned pte_pa(longint unsigned pte);
    return ((pte >> 10) & ((64'd1 << 44) - 1)) << 12;
  endfunction

  function automatic longint unsigned gindex(longint unsigned gpa, int level);
    longint unsigned mask;
    mask = (level == glevels - 1) ? 64'h7ff : 64'h1ff;
    return (gpa >> (12 + 9 * level)) & mask;
  endfunction

  // G-stage leaf for gpa at level, with tables made as needed
  function automatic void g_map(longint unsigned gpa, longint unsigned pa, int level,
                                longint unsigned flags);
    longint unsigned table_pa;
    longint unsigned addr;
    table_pa = groot;
    for (int l = glevels - 1; l > level; l--) begin
      addr = table_pa + gindex(gpa, l) * 8;
      if ((read_mem(addr) & PTE_V) == 0) begin
        mem[addr] = ((alloc_page() >> 12) << 10) | PTE_V;
      end
      table_pa = pte_pa(mem[addr]);
    end
    addr = table_pa + gindex(gpa, level) * 8;
    mem[addr] = ((pa >> 12) << 10) | flags;
  endfunction

  // Physical address of a mapped guest physical address, for building
  function automatic longint unsigned g_pa(longint unsigned gpa);
    longint unsigned table_pa;
    longint unsigned pte;
    table_pa = groot;
    for (int l = glevels - 1; l >= 0; l--) begin
      pte = read_mem(table_pa + gindex(gpa, l) * 8);
      if ((pte & (PTE_R | PTE_X)) != 0) begin
        return pte_pa(pte) + (gpa & ((64'd1 << (12 + 9 * l)) - 1));
      end
      table_pa = pte_pa(pte);
    end
    return 0;
  endfunction

  // Writes a VS-stage PTE at the guest physical address given
  function automatic void vs_write(longint unsigned gpa, longint unsigned pte);
    mem[g_pa(gpa)] = pte;
  endfunction

  // ==========================================================================
  // REFERENCE TWO-STAGE TRANSLATION
  // ==========================================================================
  // Written from the privileged specification's two-stage algorithm for a
  // walk with empty caches. Leaves need A (and D for a store), G-stage
  // leaves need U, and a VS-stage PTE address is a G-stage read needing R.
  typedef enum int {
    REF_LEAF,
    REF_PF,
    REF_AF,
    REF_GPF
  } ref_result_e;

  typedef struct {
    ref_result_e     result;
    longint unsigned pa;
    int              size;
    bit              piece;
    bit [4:0]        perm;   // r w x u d
    bit [3:0]        gperm;  // r w x d
    longint unsigned gpa;
    bit              pte_read;
    int              reads;
  } ref_t;

  typedef struct {
    int  vs_mode;  // 0 Bare, 39, 48
    int  g_mode;   // 0 Bare, 39 (Sv39x4), 48 (Sv48x4)
    longint unsigned vs_root;
    longint unsigned g_root;
    bit  store;
    bit  exec;
    bit  hlvx;
    bit  user;
    bit  sum;
    bit  vs_mxr;
    bit  mxr;
  } ref_ctx_t;

  // Reserved bits, V clear, or W without R
  function automatic bit bad_pte(longint unsigned pte);
    return ((pte >> 54) != 0) || ((pte & PTE_V) == 0)
        || (((pte & PTE_R) == 0) && ((pte & PTE_W) != 0));
  endfunction

  function automatic longint unsigned pte_ppn(longint unsigned pte);
    return (pte >> 10) & ((64'd1 << 44) - 1);
  endfunction

  // G stage: returns the physical address or a fault in r
  function automatic longint unsigned ref_g(ref_ctx_t c, longint unsigned gpa, bit pte_read,
                                            inout ref_t r, output int glevel,
                                            output bit [3:0] gperm);
    int levels;
    longint unsigned table_pa;
    glevel = 4;
    gperm  = 4'hf;
    if (c.g_mode == 0) begin
      if ((gpa >> 48) != 0) begin
        r.result = REF_AF;
      end
      return gpa;
    end
    levels = (c.g_mode == 48) ? 4 : 3;
    if ((gpa >> (levels * 9 + 2 + 12)) != 0) begin
      r.result = REF_GPF;
      r.gpa = gpa;
      r.pte_read = pte_read;
      return 0;
    end
    table_pa = c.g_root;
    for (int l = levels - 1; l >= 0; l--) begin
      longint unsigned mask;
      longint unsigned index;
      longint unsigned pte;
      bit ok;
      mask  = (l == levels - 1) ? 64'h7ff : 64'h1ff;
      index = (gpa >> (12 + 9 * l)) & mask;
      pte   = read_mem(table_pa + index * 8);
      r.reads++;
      r.gpa = gpa;
      r.pte_read = pte_read;
      if (bad_pte(pte)) begin
        r.result = REF_GPF;
        return 0;
      end
      if ((pte & (PTE_R | PTE_X)) == 0) begin
        if ((l == 0) || ((pte & (PTE_D | PTE_A | PTE_U)) != 0)) begin
          r.result = REF_GPF;
          return 0;
        end
        table_pa = pte_pa(pte);
        continue;
      end
      if (pte_read) begin
        ok = (pte & PTE_R) != 0;
      end else if (c.exec || c.hlvx) begin
        ok = (pte & PTE_X) != 0;
      end else if (c.store) begin
        ok = ((pte & PTE_R) != 0) && ((pte & PTE_W) != 0);
      end else begin
        ok = ((pte & PTE_R) != 0) || (c.mxr && ((pte & PTE_X) != 0));
      end
      ok = ok && ((pte & PTE_U) != 0);
      ok = ok && ((pte_ppn(pte) & ((64'd1 << (9 * l)) - 1)) == 0);
      ok = ok && ((pte & PTE_A) != 0) && (!c.store || pte_read || ((pte & PTE_D) != 0));
      if (!ok) begin
        r.result = REF_GPF;
        return 0;
      end
      if ((pte_ppn(pte) >> 36) != 0) begin
        r.result = REF_AF;
        return 0;
      end
      glevel = l;
      gperm = {(pte & PTE_R) != 0, (pte & PTE_W) != 0, (pte & PTE_X) != 0, (pte & PTE_D) != 0};
      return (pte_ppn(pte) << 12) + (gpa & ((64'd1 << (12 + 9 * l)) - 1));
    end
    return 0;
  endfunction

  function automatic ref_t ref_translate(ref_ctx_t c, longint unsigned va);
    ref_t r;
    longint unsigned gpa;
    longint unsigned pa;
    int vs_level;
    int glevel;
    bit [3:0] gperm;
    r = '{result: REF_LEAF, pa: 0, size: 0, piece: 0, perm: 0, gperm: 0, gpa: 0, pte_read: 0,
          reads: 0};
    vs_level = 4;
    r.perm = {4'b1110, 1'b1};
    r.perm[1] = c.user;
    gpa = va;
    if (c.vs_mode != 0) begin
      int levels;
      longint unsigned table_gpa;
      levels = (c.vs_mode == 48) ? 4 : 3;
      table_gpa = c.vs_root;
      for (int l = levels - 1; l >= 0; l--) begin
        longint unsigned pte;
        longint unsigned pte_gpa;
        bit ok;
        pte_gpa = table_gpa + ((va >> (12 + 9 * l)) & 64'h1ff) * 8;
        pa = ref_g(c, pte_gpa, 1'b1, r, glevel, gperm);
        if (r.result != REF_LEAF) begin
          return r;
        end
        pte = read_mem(pa);
        r.reads++;
        if (bad_pte(pte)) begin
          r.result = REF_PF;
          return r;
        end
        if ((pte & (PTE_R | PTE_X)) == 0) begin
          if ((l == 0) || ((pte & (PTE_D | PTE_A | PTE_U)) != 0)) begin
            r.result = REF_PF;
            return r;
          end
          table_gpa = pte_pa(pte);
          continue;
        end
        if (c.user) begin
          ok = (pte & PTE_U) != 0;
        end else begin
          ok = ((pte & PTE_U) == 0) || (c.sum && !c.exec);
        end
        if (c.exec || c.hlvx) begin
          ok = ok && ((pte & PTE_X) != 0);
        end else if (c.store) begin
          ok = ok && ((pte & PTE_W) != 0);
        end else begin
          ok = ok && (((pte & PTE_R) != 0) || (c.vs_mxr && ((pte & PTE_X) != 0)));
        end
        ok = ok && ((pte_ppn(pte) & ((64'd1 << (9 * l)) - 1)) == 0);
        ok = ok && ((pte & PTE_A) != 0) && (!c.store || ((pte & PTE_D) != 0));
        if (!ok) begin
          r.result = REF_PF;
          return r;
        end
        vs_level = l;
        r.perm = {(pte & PTE_R) != 0, (pte & PTE_W) != 0, (pte & PTE_X) != 0, (pte & PTE_U) != 0,
                  (pte & PTE_D) != 0};
        gpa = (pte_ppn(pte) << 12) + (va & ((64'd1 << (12 + 9 * l)) - 1));
        break;
      end
    end
    gpa = gpa & ~64'hfff;
    pa = ref_g(c, gpa, 1'b0, r, glevel, gperm);
    if (r.result != REF_LEAF) begin
      return r;
    end
    if ((pa >> 48) != 0) begin
      r.result = REF_AF;
      return r;
    end
    r.pa    = pa;
    r.gperm = gperm;
    r.size  = (glevel < vs_level) ? glevel : vs_level;
    r.piece = (vs_level != 4) && (glevel < vs_level);
    return r;
  endfunction

  // ==========================================================================
  // DRIVING AND CHECKING
  // ==========================================================================
  ref_ctx_t ctx;
  leaf_t    case_leaf;    // fill of the last case
  int       miss_cycles;  // from the miss to its fill
  gfault_t  case_gfault;

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic set_csr(ref_ctx_t c, logic [VMID_W-1:0] vmid, logic [ASID_W-1:0] asid);
    csr = '0;
    csr.priv = c.user ? PRIV_U : PRIV_S;
    csr.ls_priv = csr.priv;
    csr.virt = 1'b1;
    csr.ls_virt = 1'b1;
    csr.vsatp_mode = (c.vs_mode == 48) ? SATP_MODE_SV48 :
                     (c.vs_mode == 39) ? SATP_MODE_SV39 : SATP_MODE_BARE;
    csr.vsatp_ppn = SATP_PPN_W'(c.vs_root >> 12);
    csr.vsatp_asid = asid;
    csr.hgatp_mode = (c.g_mode == 48) ? HGATP_MODE_SV48X4 :
                     (c.g_mode == 39) ? HGATP_MODE_SV39X4 : 4'd0;
    csr.hgatp_ppn = SATP_PPN_W'(c.g_root >> 12);
    csr.hgatp_vmid = vmid;
    csr.vs_sum = c.sum;
    csr.vs_mxr = c.vs_mxr;
    csr.mxr = c.mxr;
  endtask

  // One miss on load pipe 0; waits for its fill
  task automatic miss(input ref_ctx_t c, input longint unsigned va, input tkind_e kind,
                      input bit refused, output result_e result, output leaf_t leaf,
                      output gfault_t gfault, output int walk_reads);
    int start_reads;
    int cycles;
    @(negedge clk);
    start_reads = reads;
    ls_miss = 2'b01;
    ls_req = '0;
    ls_req[0].vpn = VPN_W'(va >> 12);
    ls_req[0].ctx = '{kind: kind, vmid: csr.hgatp_vmid,
                      asid: (kind == KIND_HOST) ? csr.satp_asid : csr.vsatp_asid};
    if (kind == KIND_HOST) begin
      ls_req[0].ctx.vmid = '0;
    end
    ls_req[0].priv = c.user ? PRIV_U : PRIV_S;
    ls_req[0].store = c.store;
    ls_req[0].hlvx = c.hlvx;
    ls_req[0].gstage_refused = refused;
    @(negedge clk);
    ls_miss = '0;
    cycles = 0;
    while (!(fill_valid && fill_slots[SLOT_LS0]) && (cycles < 2000)) begin
      @(negedge clk);
      cycles++;
    end
    miss_cycles = cycles + 1;
    result = fill_result;
    leaf = fill_leaf;
    gfault = fill_gfault;
    repeat (4) @(negedge clk);
    walk_reads = reads - start_reads;
  endtask

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("tb: FAIL %s", what);
    end
  endfunction

  // A fill against the reference result
  function automatic void compare(string name, ref_t want, longint unsigned va, result_e result,
                                  leaf_t leaf, gfault_t gfault);
    check(leaf.vpn == VPN_W'(va >> 12), {name, ": vpn"});
    check(leaf.kind == KIND_GUEST, {name, ": kind"});
    unique case (want.result)
      REF_LEAF: begin
        check(result == RESULT_LEAF, {name, ": result leaf"});
        check(64'(leaf.ppn) == (want.pa >> 12), {name, ": ppn"});
        check(int'(leaf.size) == want.size, {name, ": size"});
        check(leaf.piece == want.piece, {name, ": piece"});
        check({leaf.perm.r, leaf.perm.w, leaf.perm.x, leaf.perm.u, leaf.perm.d} == want.perm,
              {name, ": VS permissions"});
        check({leaf.gperm.r, leaf.gperm.w, leaf.gperm.x, leaf.gperm.d} == want.gperm,
              {name, ": G-stage permissions"});
      end
      REF_PF:  check(result == RESULT_PAGE_FAULT, {name, ": page fault"});
      REF_AF:  check(result == RESULT_ACCESS_FAULT, {name, ": access fault"});
      default: begin
        check(result == RESULT_GUEST_PAGE_FAULT, {name, ": guest-page fault"});
        check(gfault.gpa_shift == (want.gpa >> 2), {name, ": guest physical address"});
        check(gfault.pte_read == want.pte_read, {name, ": PTE read"});
      end
    endcase
  endfunction

  // Compares a fill with the reference, and the read count when asked
  task automatic run_case(string name, ref_ctx_t c, longint unsigned va, int want_reads,
                          bit refused = 1'b0);
    ref_t want;
    result_e result;
    leaf_t leaf;
    gfault_t gfault;
    int walk_reads;
    want = ref_translate(c, va);
    miss(c, va, KIND_GUEST, refused, result, leaf, gfault, walk_reads);
    case_leaf   = leaf;
    case_gfault = gfault;
    $write("tb: %s: result %0d, ppn %h, size %0d, piece %0d, ", name, result, leaf.ppn, leaf.size,
           leaf.piece);
    $display("gpa %h, pte_read %0d, %0d reads, %0d cycles", gfault.gpa_shift << 2,
             gfault.pte_read, walk_reads, miss_cycles);
    compare(name, want, va, result, leaf, gfault);
    if (want_reads >= 0) begin
      check(walk_reads == want_reads, $sformatf("%s: %0d reads, %0d expected", name, walk_reads,
                                                want_reads));
      check(want.reads == want_reads, $sformatf("%s: reference made %0d reads", name, want.reads));
    end
  endtask

  // A guest fetch miss; waits for its fill
  task automatic fetch_case(string name, ref_ctx_t c, longint unsigned va);
    ref_t want;
    int cycles;
    want = ref_translate(c, va);
    @(negedge clk);
    itlb_req = '{valid: 1'b1, vaddr: va};
    cycles = 0;
    while (!(fill_valid && fill_slots[SLOT_FETCH]) && (cycles < 2000)) begin
      @(negedge clk);
      cycles++;
    end
    itlb_req = '0;
    $display("tb: %s: result %0d, ppn %h, gpa %h", name, fill_result, fill_leaf.ppn,
             fill_gfault.gpa_shift << 2);
    check(fill_vaddr == va, {name, ": fetch address"});
    compare(name, want, va, fill_result, fill_leaf, fill_gfault);
    case_gfault = fill_gfault;
    repeat (4) @(negedge clk);
  endtask

  // Misses on both load pipes in one cycle, each walked by its own walker
  task automatic pair_case(string name, ref_ctx_t c, longint unsigned va0, longint unsigned va1);
    ref_t want[2];
    logic [1:0] seen;
    int cycles;
    want[0] = ref_translate(c, va0);
    want[1] = ref_translate(c, va1);
    @(negedge clk);
    ls_miss = 2'b11;
    ls_req = '0;
    for (int p = 0; p < 2; p++) begin
      ls_req[p].vpn = VPN_W'(((p == 0) ? va0 : va1) >> 12);
      ls_req[p].ctx = '{kind: KIND_GUEST, vmid: csr.hgatp_vmid, asid: csr.vsatp_asid};
      ls_req[p].priv = c.user ? PRIV_U : PRIV_S;
      ls_req[p].store = c.store;
    end
    @(negedge clk);
    ls_miss = '0;
    seen = '0;
    cycles = 0;
    while ((seen != 2'b11) && (cycles < 4000)) begin
      for (int p = 0; p < 2; p++) begin
        if (fill_valid && fill_slots[SLOT_LS0+p]) begin
          seen[p] = 1'b1;
          compare($sformatf("%s, pipe %0d", name, p), want[p], (p == 0) ? va0 : va1, fill_result,
                  fill_leaf, fill_gfault);
        end
      end
      @(negedge clk);
      cycles++;
    end
    check(seen == 2'b11, {name, ": both fills"});
    $display("tb: %s: both fills after %0d cycles", name, cycles);
    repeat (4) @(negedge clk);
  endtask

  // Fence as the fence sequencer presents it: kill, then its first cycle
  task automatic send_fence(sfence_kind_e kind, bit has_vmid, logic [VMID_W-1:0] vmid);
    @(negedge clk);
    fence_kill = 1'b1;
    fence_busy = 1'b1;
    @(negedge clk);
    fence_kill = 1'b0;
    fence.start = 1'b1;
    fence.kind = kind;
    fence.has_vmid = has_vmid;
    fence.vmid = vmid;
    @(negedge clk);
    fence = '0;
    fence_busy = 1'b0;
  endtask

  // ==========================================================================
  // SCENARIOS
  // ==========================================================================
  // Each VS-stage table and the final page sit under another top G-stage
  // index, so no cached G-stage table serves the next one.
  localparam longint unsigned GB = 64'd1 << 30;
  localparam longint unsigned TB512 = 64'd1 << 39;

  initial begin
    result_e result;
    leaf_t leaf;
    gfault_t gfault;
    int walk_reads;
    longint unsigned va;

    errors = 0;
    checks = 0;
    reads = 0;
    pend_valid = '0;
    pend = '0;
    walk_resp = '0;
    ls_miss = '0;
    ls_req = '0;
    itlb_req = '0;
    fence = '0;
    fence_busy = 1'b0;
    fence_kill = 1'b0;
    next_page = 64'h8100_0000;
    reset_dut();

    // SV39 UNDER SV39X4
    glevels = 3;
    groot = 64'h8000_0000;
    ctx = '{vs_mode: 39, g_mode: 39, vs_root: 1 * GB, g_root: groot, default: 0};
    set_csr(ctx, 14'h2a5, 16'h0033);
    g_map(1 * GB, 64'h8200_0000, 0, LEAF_RWX | PTE_U);
    g_map(2 * GB, 64'h8200_1000, 0, LEAF_RWX | PTE_U);
    g_map(3 * GB, 64'h8200_2000, 0, LEAF_RWX | PTE_U);
    g_map(4 * GB + 64'h5000, 64'h8300_7000, 0, LEAF_RWX | PTE_U);
    va = 64'h0000_0020_1020_3000;
    vs_write(1 * GB + ((va >> 30) & 9'h1ff) * 8, ((2 * GB >> 12) << 10) | PTE_V);
    vs_write(2 * GB + ((va >> 21) & 9'h1ff) * 8, ((3 * GB >> 12) << 10) | PTE_V);
    vs_write(3 * GB + ((va >> 12) & 9'h1ff) * 8, (((4 * GB + 64'h5000) >> 12) << 10) | LEAF_RWX);
    run_case("Sv39 under Sv39x4, 4 KiB", ctx, va, 15);
    check(case_leaf.ppn == 36'h0_8300_7, "Sv39 under Sv39x4: physical page worked out by hand");
    miss(ctx, va, KIND_GUEST, 1'b0, result, leaf, gfault, walk_reads);
    check((result == RESULT_LEAF) && (walk_reads == 0) && (leaf.ppn == 36'h0_8300_7),
          "second miss hits the guest entry");

    // The same page and ASID as a host lookup must not hit the guest entry
    csr.satp_asid = csr.vsatp_asid;
    csr.satp_mode = SATP_MODE_SV39;
    csr.satp_ppn  = SATP_PPN_W'(64'h8700_0000 >> 12);
    miss(ctx, va, KIND_HOST, 1'b0, result, leaf, gfault, walk_reads);
    check((result == RESULT_PAGE_FAULT) && (walk_reads == 1), "host lookup misses guest entry");

    // A refused miss walks again
    miss(ctx, va, KIND_GUEST, 1'b1, result, leaf, gfault, walk_reads);
    check((result == RESULT_LEAF) && (walk_reads > 0), "refused miss skips the L2 TLB hit");

    // A store to a page whose G-stage leaf has no W
    reset_dut();
    g_map(4 * GB + 64'h6000, 64'h8300_8000, 0, PTE_V | PTE_R | PTE_A | PTE_D | PTE_U);
    vs_write(3 * GB + (((va + 64'h1000) >> 12) & 9'h1ff) * 8,
             (((4 * GB + 64'h6000) >> 12) << 10) | LEAF_RWX);
    ctx.store = 1'b1;
    run_case("store, G-stage leaf without W", ctx, va + 64'h1000, 15);
    ctx.store = 1'b0;

    // 2 MiB guest leaf over 4 KiB G-stage pages is a 4 KiB piece
    reset_dut();
    va = 64'h0000_0020_1060_0000 + 64'h3000;
    g_map(5 * GB + 64'h3000, 64'h8400_3000, 0, LEAF_RWX | PTE_U);
    vs_write(2 * GB + ((va >> 21) & 9'h1ff) * 8, ((5 * GB >> 12) << 10) | LEAF_RWX);
    run_case("2 MiB guest leaf over a 4 KiB G-stage page", ctx, va, -1);

    // 4 KiB guest leaf over a 2 MiB G-stage page is the piece touched
    reset_dut();
    va = 64'h0000_0020_1020_7000;
    g_map(6 * GB, 64'h8800_0000, 1, LEAF_RWX | PTE_U);
    vs_write(3 * GB + ((va >> 12) & 9'h1ff) * 8, (((6 * GB + 64'h1_5000) >> 12) << 10) | LEAF_RWX);
    run_case("4 KiB guest leaf over a 2 MiB G-stage page", ctx, va, -1);
    check(case_leaf.ppn == 36'h0_8801_5, "2 MiB G-stage page: piece worked out by hand");

    // Final guest physical address past 41 bits
    reset_dut();
    va = 64'h0000_0020_1020_8000;
    vs_write(3 * GB + ((va >> 12) & 9'h1ff) * 8, (((64'd1 << 41) >> 12) << 10) | LEAF_RWX);
    run_case("guest physical address past Sv39x4", ctx, va, -1);
    check(case_gfault.gpa_shift == (64'd1 << 39), "Sv39x4 width: htval worked out by hand");

    // Guest fetch of the first page, then two walks at once
    reset_dut();
    fetch_case("guest fetch, Sv39 under Sv39x4", ctx, 64'h0000_0020_1020_3000);
    reset_dut();
    pair_case("two nested walks", ctx, 64'h0000_0020_1020_3000, 64'h0000_0020_1060_3000);

    // G-STAGE FENCE OF EVERY VMID
    reset_dut();
    va = 64'h0000_0020_1020_3000;
    run_case("refill before a G-stage fence", ctx, va, -1);
    send_fence(SFENCE_GSTAGE, 1'b0, '0);
    miss(ctx, va, KIND_GUEST, 1'b0, result, leaf, gfault, walk_reads);
    check((result == RESULT_LEAF) && (walk_reads == 15), "G-stage fence empties guest entries");

    // hgatp Bare: a VS-stage table past 48 physical bits
    reset_dut();
    ctx = '{vs_mode: 39, g_mode: 0, vs_root: 64'h1_0000_0000_0000, g_root: 0, default: 0};
    set_csr(ctx, 14'h2a5, 16'h0033);
    run_case("hgatp Bare, table past 48 bits", ctx, va, -1);

    // Guest fetch under vsatp Bare with bit 50 set: guest-page fault, no walk
    reset_dut();
    ctx = '{vs_mode: 0, g_mode: 39, vs_root: 0, g_root: groot, default: 0};
    set_csr(ctx, 14'h2a5, 16'h0033);
    walk_reads = reads;
    fetch_case("guest fetch past 50 bits under vsatp Bare", ctx, 64'h0004_0000_0000_1000);
    check(reads == walk_reads, "wide guest fetch makes no read");

    // SV48 UNDER SV48X4
    reset_dut();
    glevels = 4;
    groot = 64'h9000_0000;
    ctx = '{vs_mode: 48, g_mode: 48, vs_root: 1 * TB512, g_root: groot, default: 0};
    set_csr(ctx, 14'h0011, 16'h0101);
    for (int k = 1; k <= 4; k++) begin
      g_map(k * TB512, 64'h9200_0000 + (k - 1) * 64'h1000, 0, LEAF_RWX | PTE_U);
    end
    g_map(5 * TB512 + 64'h9000, 64'h9300_9000, 0, LEAF_RWX | PTE_U);
    va = 64'h0000_7f80_4020_1000;
    vs_write(1 * TB512 + ((va >> 39) & 9'h1ff) * 8, ((2 * TB512 >> 12) << 10) | PTE_V);
    vs_write(2 * TB512 + ((va >> 30) & 9'h1ff) * 8, ((3 * TB512 >> 12) << 10) | PTE_V);
    vs_write(3 * TB512 + ((va >> 21) & 9'h1ff) * 8, ((4 * TB512 >> 12) << 10) | PTE_V);
    vs_write(4 * TB512 + ((va >> 12) & 9'h1ff) * 8,
             (((5 * TB512 + 64'h9000) >> 12) << 10) | LEAF_RWX);
    run_case("Sv48 under Sv48x4, 4 KiB", ctx, va, 24);
    check(case_leaf.ppn == 36'h0_9300_9, "Sv48 under Sv48x4: physical page worked out by hand");

    // G-stage fault on the address of the level-1 VS-stage PTE: the table's
    // guest physical page has a G-stage leaf without U
    reset_dut();
    va = 64'h0000_7f80_4060_1000;
    g_map(6 * TB512, 64'h9400_0000, 0, LEAF_RWX);
    vs_write(2 * TB512 + ((va >> 30) & 9'h1ff) * 8, ((6 * TB512 >> 12) << 10) | PTE_V);
    run_case("Sv48 under Sv48x4, G-stage fault on a VS-stage PTE address", ctx, va, 14);
    check(case_gfault.gpa_shift == ((6 * TB512 + ((va >> 21) & 9'h1ff) * 8) >> 2),
          "PTE address fault: htval worked out by hand");

    $display("tb: %0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

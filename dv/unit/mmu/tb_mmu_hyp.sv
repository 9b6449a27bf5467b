// Directed testbench of two-stage translation in the MMU, checked against its transaction-level model.
module tb_mmu_hyp;

  import enc_pkg::*;
  import enc_mmu_model_pkg::*;

  localparam longint unsigned G_POOL    = 64'h0000_5000_0000;
  localparam longint unsigned VS_POOL   = 64'h0000_5800_0000;
  localparam longint unsigned HOST_POOL = 64'h0000_6000_0000;

  // ==========================================================================
  // CLOCK AND RESET
  // ==========================================================================
  logic clk;
  logic rst_n;
  int   errors;
  int   checks;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial begin
    #20000000;
    $display("tb_mmu_hyp: watchdog");
    $display("TEST FAILED");
    $finish;
  end

  // ==========================================================================
  // DUT
  // ==========================================================================
  csr_state_t                     gct_csr;
  flush_t                         gct_flush;
  csr_bus_t                       csr_bus;
  xlen_t                          csr_rdata;
  sfence_t                        sfence;
  logic                           sfence_done;
  sfence_t                        ifu_sfence;
  tlb_req_t  [NUM_LS_PIPES-1:0]   req;
  tlb_resp_t [NUM_LS_PIPES-1:0]   resp;
  logic                           fill;
  walk_req_t                      walk_req;
  logic                           walk_ready;
  walk_resp_t                     walk_resp;
  itlb_req_t                      itlb_req;
  itlb_fill_t                     itlb_fill;
  pmp_req_t                       fetch_pmp;
  logic [FETCH_GRANULES-1:0]      fetch_fault;

  enc_mmu dut (
    .clk_i                  (clk),
    .rst_ni                 (rst_n),
    .gct_csr_i              (gct_csr),
    .gct_flush_i            (gct_flush),
    .gct_mmu_csr_i          (csr_bus),
    .mmu_gct_csr_rdata_o    (csr_rdata),
    .gct_mmu_sfence_i       (sfence),
    .mmu_gct_sfence_done_o  (sfence_done),
    .mmu_ifu_sfence_o       (ifu_sfence),
    .lsu_mmu_req_i          (req),
    .mmu_lsu_resp_o         (resp),
    .mmu_lsu_fill_o         (fill),
    .mmu_lsu_walk_req_o     (walk_req),
    .lsu_mmu_walk_ready_i   (walk_ready),
    .lsu_mmu_walk_resp_i    (walk_resp),
    .ifu_mmu_itlb_req_i     (itlb_req),
    .mmu_ifu_itlb_fill_o    (itlb_fill),
    .ifu_mmu_pmp_i          (fetch_pmp),
    .mmu_ifu_pmp_fault_o    (fetch_fault)
  );

  // ==========================================================================
  // TABLES
  // ==========================================================================
  enc_mmu_model model;

  longint unsigned g_next;
  longint unsigned vs_next;
  longint unsigned host_next;

  function automatic longint unsigned level_mask(int level);
    return (64'd1 << (12 + 9 * level)) - 1;
  endfunction

  function automatic longint unsigned leaf_of(longint unsigned target, longint unsigned flags);
    return ((target >> 12) << PTE_PPN_LSB) | flags;
  endfunction

  function automatic longint unsigned new_page(ref longint unsigned next, input longint unsigned align);
    longint unsigned base;
    base = (next + align - 1) & ~(align - 1);
    next = base + 64'h1000;
    return base;
  endfunction

  // PTE address for addr at level, making tables as needed. The root of a
  // G-stage table has 2048 entries. VS tables lie at guest physical
  // addresses that the G stage under g_root maps one to one.
  function automatic longint unsigned entry_of(bit gstage, longint unsigned root, int top,
                                               longint unsigned addr, int level,
                                               longint unsigned g_root, int g_levels);
    longint unsigned table_base;
    longint unsigned entry;
    longint unsigned pte;
    table_base = root;
    for (int l = top; l > level; l--) begin
      entry = table_base + (((addr >> (12 + 9 * l)) & ((gstage && (l == top)) ? 64'h7FF : 64'h1FF)) << 3);
      pte = model.read(entry);
      if (pte == 0) begin
        if (gstage) begin
          pte = leaf_of(new_page(g_next, 64'h1000), PTE_V);
        end else if ((root >= VS_POOL) && (root < HOST_POOL)) begin
          longint unsigned page;
          page = new_page(vs_next, 64'h1000);
          pte = leaf_of(page, PTE_V);
          if (g_levels != 0) begin
            map(1'b1, g_root, g_levels - 1, page, 0, leaf_of(page, PTE_V | PTE_U | PTE_A | PTE_R), 0, 0);
          end
        end else begin
          pte = leaf_of(new_page(host_next, 64'h1000), PTE_V);
        end
        model.write(entry, pte);
      end
      table_base = ((pte >> PTE_PPN_LSB) & ((64'd1 << PTE_PPN_BITS) - 1)) << 12;
    end
    return table_base + (((addr >> (12 + 9 * level)) & ((gstage && (level == top)) ? 64'h7FF : 64'h1FF)) << 3);
  endfunction

  function automatic void map(bit gstage, longint unsigned root, int top, longint unsigned addr,
                              int level, longint unsigned leaf, longint unsigned g_root,
                              int g_levels);
    model.write(entry_of(gstage, root, top, addr, level, g_root, g_levels), leaf);
  endfunction

  // ==========================================================================
  // WALK MEMORY
  // ==========================================================================
  int              read_latency;
  int              walk_reads;
  bit              pending_valid [2];
  int              pending_due [2];
  longint unsigned pending_addr [2];

  always @(posedge clk) begin
    bit sent;
    sent = 1'b0;
    walk_resp <= '0;
    if (!rst_n) begin
      pending_valid[0] = 1'b0;
      pending_valid[1] = 1'b0;
    end else begin
      for (int id = 0; id < 2; id++) begin
        if (pending_valid[id] && (cycle >= pending_due[id]) && !sent) begin
          sent = 1'b1;
          walk_resp.valid <= 1'b1;
          walk_resp.id    <= 1'(id);
          walk_resp.err   <= model.bus_error.exists(pending_addr[id]);
          walk_resp.data  <= model.read(pending_addr[id]);
          pending_valid[id] = 1'b0;
        end
      end
      if (walk_req.valid && walk_ready) begin
        if (pending_valid[walk_req.id]) begin
          errors++;
          $display("MISMATCH walker %0d sent a second read", walk_req.id);
        end
        pending_valid[walk_req.id] = 1'b1;
        pending_addr[walk_req.id]  = 64'(walk_req.paddr) & ~64'h7;
        pending_due[walk_req.id]   = cycle + read_latency;
        walk_reads++;
      end
    end
    walk_ready <= 1'b1;
  end

  // ==========================================================================
  // DRIVERS
  // ==========================================================================
  task automatic csr_write(int csr, longint unsigned value);
    @(posedge clk);
    csr_bus.we    <= 1'b1;
    csr_bus.addr  <= 12'(csr);
    csr_bus.wdata <= value;
    @(posedge clk);
    csr_bus.we    <= 1'b0;
  endtask

  function automatic context_t state_of(acc_ctx_t ctx);
    context_t state;
    state.priv        = int'(ctx.priv);
    state.virt        = ctx.virt;
    state.hlvx        = ctx.hlvx;
    state.sum         = gct_csr.sum;
    state.mxr         = gct_csr.mxr;
    state.satp_mode   = int'(gct_csr.satp_mode);
    state.root_ppn    = longint'(gct_csr.satp_ppn);
    state.vs_sum      = gct_csr.vs_sum;
    state.vs_mxr      = gct_csr.vs_mxr;
    state.vsatp_mode  = int'(gct_csr.vsatp_mode);
    state.vs_root_ppn = longint'(gct_csr.vsatp_ppn);
    state.hgatp_mode  = int'(gct_csr.hgatp_mode);
    state.g_root_ppn  = longint'(gct_csr.hgatp_ppn);
    return state;
  endfunction

  function automatic acc_ctx_t guest(priv_e priv, bit hlvx = 1'b0);
    acc_ctx_t ctx;
    ctx.virt = 1'b1;
    ctx.priv = priv;
    ctx.hlvx = hlvx;
    return ctx;
  endfunction

  task automatic lookup(int pipe, longint unsigned va, bit store, acc_ctx_t ctx,
                        output tlb_resp_t answer);
    @(posedge clk);
    req[pipe].valid <= 1'b1;
    req[pipe].vaddr <= va;
    req[pipe].store <= store;
    req[pipe].size  <= SIZE_D;
    req[pipe].ctx   <= ctx;
    @(posedge clk);
    req[pipe] <= '0;
    @(posedge clk);
    @(negedge clk);
    answer = resp[pipe];
  endtask

  task automatic wait_fill();
    int waited;
    waited = 0;
    while (!fill && (waited < 5000)) begin
      @(negedge clk);
      waited++;
    end
    if (!fill) begin
      errors++;
      $display("MISMATCH no mmu_lsu_fill after a miss");
    end
  endtask

  // An access recycled on each fill until it is answered, checked against
  // the model. first_miss gives the miss bit of its first answer.
  int last_reads;
  bit first_miss;

  task automatic xaccess(string what, int pipe, longint unsigned va, bit store, acc_ctx_t ctx);
    tlb_resp_t    answer;
    translation_t wanted;
    int           tries;
    int           cause;
    bit           ok;
    walk_reads = 0;
    lookup(pipe, va, store, ctx, answer);
    first_miss = answer.miss;
    tries = 0;
    while (answer.miss && (tries < 8)) begin
      tries++;
      wait_fill();
      lookup(pipe, va, store, ctx, answer);
    end
    last_reads = walk_reads;
    wanted = model.translate(va, store ? ACCESS_STORE : ACCESS_LOAD, state_of(ctx));
    checks++;
    if (wanted.kind == RESULT_OK) begin
      ok = !answer.miss && !answer.exc.valid && (64'(answer.paddr) == wanted.paddr);
    end else begin
      cause = enc_mmu_model::exception_cause(store ? ACCESS_STORE : ACCESS_LOAD, wanted.kind);
      ok = !answer.miss && answer.exc.valid && (int'(answer.exc.cause) == cause);
      if (wanted.kind == RESULT_GUEST_PAGE_FAULT) begin
        ok &= (64'(answer.htrap.gpa_shift) == enc_mmu_model::htval(wanted))
              && (answer.htrap.pte_read == (enc_mmu_model::htinst(wanted) == int'(TINST_PTE_READ)));
      end
    end
    if (!ok) begin
      errors++;
      $display("MISMATCH cycle %0d %s: %s %016h virt %0d priv %0d hlvx %0d: miss %0d exc %0d cause %0d paddr %012h gpa>>2 %0h pte_read %0d, expected kind %0d cause %0d paddr %012h gpa>>2 %0h pte_read %0d",
               cycle, what, store ? "store" : "load", va, ctx.virt, ctx.priv, ctx.hlvx, answer.miss,
               answer.exc.valid, answer.exc.cause, answer.paddr, answer.htrap.gpa_shift,
               answer.htrap.pte_read, wanted.kind,
               enc_mmu_model::exception_cause(store ? ACCESS_STORE : ACCESS_LOAD, wanted.kind),
               wanted.paddr, wanted.gpa >> 2, wanted.pte_read);
    end
  endtask

  task automatic expect_true(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("MISMATCH %s", what);
    end
  endtask

  task automatic fence(sfence_kind_e kind, bit has_addr, longint unsigned va, bit has_asid,
                       int asid, bit has_vmid, int vmid);
    sfence_t f;
    int      waited;
    f = '0;
    f.valid    = 1'b1;
    f.kind     = kind;
    f.has_addr = has_addr;
    f.vaddr    = va;
    f.has_asid = has_asid;
    f.asid     = ASID_W'(asid);
    f.has_vmid = has_vmid;
    f.vmid     = VMID_W'(vmid);
    @(posedge clk);
    sfence <= f;
    @(posedge clk);
    sfence <= '0;
    waited = 0;
    @(negedge clk);
    while (!sfence_done && (waited < 5000)) begin
      @(negedge clk);
      waited++;
    end
    expect_true(sfence_done, "fence done");
    model.fence(f);
  endtask

  // A fill's guest physical address of the final page may leave bits 11:2
  // for the IFU, which keeps the fetch address, to put in
  function automatic bit gpa_matches(longint unsigned gpa_shift, translation_t wanted);
    if (gpa_shift == enc_mmu_model::htval(wanted)) begin
      return 1'b1;
    end
    return !wanted.pte_read && ((gpa_shift & 64'h3FF) == 0)
           && (gpa_shift == (enc_mmu_model::htval(wanted) & ~64'h3FF));
  endfunction

  // The fill for a fetch, judged as the IFU judges it
  task automatic fetch(string what, longint unsigned va);
    translation_t wanted;
    acc_ctx_t     ctx;
    int           waited;
    int           got;
    int           want;
    longint unsigned mask;
    @(posedge clk);
    itlb_req.valid <= 1'b1;
    itlb_req.vaddr <= va;
    waited = 0;
    @(negedge clk);
    while (!itlb_fill.valid && (waited < 5000)) begin
      @(negedge clk);
      waited++;
    end
    ctx = '{virt: gct_csr.virt, priv: gct_csr.priv, hlvx: 1'b0};
    wanted = model.translate(va, ACCESS_FETCH, state_of(ctx), 1'b0);
    want = (wanted.kind == RESULT_OK) ? 0 : enc_mmu_model::exception_cause(ACCESS_FETCH, wanted.kind);
    if (itlb_fill.exc.valid) begin
      got = int'(itlb_fill.exc.cause);
    end else if (!(gct_csr.virt && (gct_csr.vsatp_mode == SATP_MODE_BARE))
                 && (!itlb_fill.x || ((gct_csr.priv == PRIV_U) != itlb_fill.u))) begin
      got = 12;
    end else begin
      got = 0;
    end
    mask = (itlb_fill.size == PAGE_4K) ? 64'hFFF : (itlb_fill.size == PAGE_2M) ? 64'h1F_FFFF
           : 64'h3FFF_FFFF;
    checks++;
    if (!itlb_fill.valid || (got != want)
        || ((want == 0) && (((64'(itlb_fill.ppn) << 12) & ~mask | (va & mask)) != wanted.paddr))
        || ((wanted.kind == RESULT_GUEST_PAGE_FAULT)
            && (!gpa_matches(64'(itlb_fill.htrap.gpa_shift), wanted)
                || (itlb_fill.htrap.pte_read != wanted.pte_read)))) begin
      errors++;
      $display("MISMATCH cycle %0d %s: fetch %016h: fill %0d cause %0d ppn %09h gva %0d gpa>>2 %0h pte_read %0d, expected cause %0d paddr %012h gpa>>2 %0h",
               cycle, what, va, itlb_fill.valid, got, itlb_fill.ppn, itlb_fill.htrap.gva,
               itlb_fill.htrap.gpa_shift, itlb_fill.htrap.pte_read, want, wanted.paddr,
               enc_mmu_model::htval(wanted));
    end
    @(posedge clk);
    itlb_req <= '0;
    @(posedge clk);
  endtask

  // Every write that changes translation ends with a refetch
  task automatic refetch();
    @(posedge clk);
    gct_flush.valid <= 1'b1;
    gct_flush.kind  <= FLUSH_REFETCH;
    @(posedge clk);
    gct_flush <= '0;
  endtask

  task automatic set_guest(int vsatp_mode, longint unsigned vs_root, int asid, int hgatp_mode,
                           longint unsigned g_root, int vmid);
    @(posedge clk);
    gct_csr.vsatp_mode <= 4'(vsatp_mode);
    gct_csr.vsatp_ppn  <= SATP_PPN_W'(vs_root >> 12);
    gct_csr.vsatp_asid <= ASID_W'(asid);
    gct_csr.hgatp_mode <= 4'(hgatp_mode);
    gct_csr.hgatp_ppn  <= SATP_PPN_W'(g_root >> 12);
    gct_csr.hgatp_vmid <= VMID_W'(vmid);
    @(posedge clk);
    gct_flush.valid <= 1'b1;
    gct_flush.kind  <= FLUSH_REFETCH;
    @(posedge clk);
    gct_flush <= '0;
  endtask

  // ==========================================================================
  // CASES
  // ==========================================================================
  longint unsigned g_root;
  longint unsigned g_root_b;
  longint unsigned vs_root;

  function automatic void new_guest_tables(int g_levels);
    model.clear();
    g_next  = G_POOL;
    vs_next = VS_POOL;
    g_root  = new_page(g_next, 64'h4000);
    g_next  = g_root + 64'h4000;
    g_root_b = g_next;
    g_next  = g_root_b + 64'h4000;
    vs_root = new_page(vs_next, 64'h1000);
    map(1'b1, g_root, g_levels - 1, vs_root, 0, leaf_of(vs_root, PTE_V | PTE_U | PTE_A | PTE_R), 0, 0);
  endfunction

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    model.reset_tlbs();
    repeat (2) @(posedge clk);
    csr_write(CSR_PMPADDR0, 64'h003F_FFFF_FFFF_FFFF);
    csr_write(CSR_PMPCFG0, 64'h1F);
  endtask

  localparam longint unsigned URWX = PTE_V | PTE_U | PTE_A | PTE_D | PTE_R | PTE_W | PTE_X;
  localparam longint unsigned SRWX = PTE_V | PTE_A | PTE_D | PTE_R | PTE_W | PTE_X;

  task automatic basic_cases();
    longint unsigned entry;

    // Sv39 under Sv39x4: a cold walk, then a hit
    new_guest_tables(3);
    map(1'b0, vs_root, 2, 64'h4000_1000, 0, leaf_of(64'h1_0000_1000, SRWX), g_root, 3);
    map(1'b1, g_root, 2, 64'h1_0000_1000, 0, leaf_of(64'h9000_1000, URWX), 0, 0);
    set_guest(int'(SATP_MODE_SV39), vs_root, 1, int'(HGATP_MODE_SV39X4), g_root, 1);
    fence(SFENCE_GSTAGE, 0, 0, 0, 0, 0, 0);
    xaccess("Sv39 under Sv39x4", 0, 64'h4000_1008, 1'b0, guest(PRIV_S));
    expect_true(last_reads <= 15, $sformatf("Sv39 under Sv39x4 took %0d PTE reads", last_reads));
    xaccess("guest hit", 1, 64'h4000_1010, 1'b1, guest(PRIV_S));
    expect_true(!first_miss, "guest store to a filled page missed");

    // VS-stage refusal on a hit is a page fault at once
    xaccess("VS-stage U refusal", 0, 64'h4000_1010, 1'b0, guest(PRIV_U));
    expect_true(!first_miss, "VS-stage refusal on a hit went to the walker");

    // G-stage refusal on a hit goes through the walker to a guest-page fault
    map(1'b0, vs_root, 2, 64'h4000_2000, 0, leaf_of(64'h1_0000_2000, SRWX), g_root, 3);
    map(1'b1, g_root, 2, 64'h1_0000_2000, 0, leaf_of(64'h9000_2000, PTE_V | PTE_U | PTE_A | PTE_R), 0, 0);
    xaccess("load of a read-only G-stage page", 0, 64'h4000_2000, 1'b0, guest(PRIV_S));
    xaccess("store to a read-only G-stage page", 0, 64'h4000_2008, 1'b1, guest(PRIV_S));
    expect_true(first_miss, "G-stage refusal on a hit answered without the walker");
    xaccess("store again", 1, 64'h4000_2010, 1'b1, guest(PRIV_S));
    xaccess("older load after a younger store's guest-page fault", 0, 64'h4000_2018, 1'b0,
            guest(PRIV_S));
    refetch();

    // A G-stage leaf above the physical range refuses a store before its
    // address is used
    map(1'b0, vs_root, 2, 64'h4000_C000, 0, leaf_of(64'h1_0000_C000, SRWX), g_root, 3);
    map(1'b1, g_root, 2, 64'h1_0000_C000, 0,
        leaf_of(64'h1_0000_0000_C000, PTE_V | PTE_U | PTE_A | PTE_R), 0, 0);
    xaccess("store to a read-only G-stage page above 48 bits", 0, 64'h4000_C008, 1'b1,
            guest(PRIV_S));
    refetch();
    xaccess("load of a G-stage page above 48 bits", 1, 64'h4000_C008, 1'b0, guest(PRIV_S));
    refetch();

    // H3: the level-1 VS PTE address has no G-stage leaf
    entry = entry_of(1'b0, vs_root, 2, 64'h20_4000_0000, 1, g_root, 3);
    model.write(entry_of(1'b0, vs_root, 2, 64'h20_4000_0000, 2, g_root, 3),
                leaf_of(64'h5F00_0000, PTE_V));
    xaccess("H3 load", 0, 64'h20_4000_0000, 1'b0, guest(PRIV_S));
    xaccess("H3 store", 1, 64'h20_4000_0100, 1'b1, guest(PRIV_U));
    expect_true(entry != 0, "H3 tables");

    // HLVX and MXR of each stage
    map(1'b0, vs_root, 2, 64'h4000_3000, 0, leaf_of(64'h1_0000_3000, PTE_V | PTE_A | PTE_X), g_root, 3);
    map(1'b1, g_root, 2, 64'h1_0000_3000, 0, leaf_of(64'h9000_3000, PTE_V | PTE_U | PTE_A | PTE_X), 0, 0);
    map(1'b0, vs_root, 2, 64'h4000_4000, 0, leaf_of(64'h1_0000_4000, PTE_V | PTE_A | PTE_R | PTE_X), g_root, 3);
    map(1'b1, g_root, 2, 64'h1_0000_4000, 0, leaf_of(64'h9000_4000, PTE_V | PTE_U | PTE_A | PTE_R), 0, 0);
    xaccess("HLVX of execute-only pages", 0, 64'h4000_3000, 1'b0, guest(PRIV_S, 1'b1));
    xaccess("load of execute-only pages", 1, 64'h4000_3000, 1'b0, guest(PRIV_S));
    gct_csr.vs_mxr = 1'b1;
    refetch();
    xaccess("load with vsstatus.MXR", 1, 64'h4000_3000, 1'b0, guest(PRIV_S));
    gct_csr.mxr = 1'b1;
    refetch();
    xaccess("load with both MXR", 0, 64'h4000_3008, 1'b0, guest(PRIV_S));
    gct_csr.vs_mxr = 1'b0;
    refetch();
    xaccess("load with mstatus.MXR", 1, 64'h4000_3010, 1'b0, guest(PRIV_S));
    gct_csr.mxr = 1'b0;
    refetch();
    xaccess("HLVX of a G-stage read-only page", 0, 64'h4000_4000, 1'b0, guest(PRIV_S, 1'b1));

    // With no flush between them, the next access stands for an older op
    // that issues after a younger one's walk found a fault for its own kind
    xaccess("older load after a younger HLVX's guest-page fault", 1, 64'h4000_4000, 1'b0,
            guest(PRIV_S));

    // Fetch needs X in both stages, the VS stage checked first
    map(1'b0, vs_root, 2, 64'h4000_B000, 0, leaf_of(64'h1_0000_4000, PTE_V | PTE_A | PTE_R), g_root, 3);
    gct_csr.virt = 1'b1;
    refetch();
    fetch("fetch of execute-only pages", 64'h4000_3040);
    fetch("fetch of a G-stage read-only page", 64'h4000_4040);
    fetch("fetch refused by both stages", 64'h4000_B040);
    map(1'b0, vs_root, 2, 64'h4000_D000, 0, leaf_of(64'h1_0000_D000, SRWX), g_root, 3);
    map(1'b1, g_root, 2, 64'h1_0000_D000, 0, leaf_of(64'h9000_D000, PTE_V | PTE_U | PTE_A | PTE_R), 0, 0);
    xaccess("load of a G-stage read-only page before a fetch", 0, 64'h4000_D000, 1'b0,
            guest(PRIV_S));
    fetch("fetch of a G-stage read-only page after a load", 64'h4000_D100);
    gct_csr.priv = PRIV_U;
    refetch();
    fetch("fetch of an S page from VU", 64'h4000_3080);
    gct_csr.priv = PRIV_S;
    gct_csr.virt = 1'b0;
    refetch();

    // SUM of the VS stage only
    map(1'b0, vs_root, 2, 64'h4000_5000, 0, leaf_of(64'h1_0000_1000, URWX), g_root, 3);
    gct_csr.sum = 1'b1;
    refetch();
    xaccess("U page from VS without vsstatus.SUM", 0, 64'h4000_5000, 1'b0, guest(PRIV_S));
    gct_csr.sum = 1'b0;
    gct_csr.vs_sum = 1'b1;
    refetch();
    xaccess("U page from VS with vsstatus.SUM", 1, 64'h4000_5000, 1'b0, guest(PRIV_S));
    gct_csr.vs_sum = 1'b0;
    refetch();
    xaccess("U page from VU", 0, 64'h4000_5008, 1'b1, guest(PRIV_U));

    // Guest physical address past Sv39x4 under vsatp Bare
    set_guest(int'(SATP_MODE_BARE), vs_root, 1, int'(HGATP_MODE_SV39X4), g_root, 1);
    fence(SFENCE_GSTAGE, 0, 0, 0, 0, 0, 0);
    xaccess("gpa past 41 bits", 0, 64'h200_0000_0000, 1'b0, guest(PRIV_S));
    xaccess("gpa in a G-stage page", 1, 64'h1_0000_1040, 1'b0, guest(PRIV_S));
    set_guest(int'(SATP_MODE_BARE), vs_root, 1, int'(SATP_MODE_BARE), g_root, 1);
    fence(SFENCE_GSTAGE, 0, 0, 0, 0, 0, 0);
    xaccess("Bare under Bare", 0, 64'h1_0000_1040, 1'b0, guest(PRIV_U));
    xaccess("Bare under Bare past 48 bits", 0, 64'h1_0000_0000_1040, 1'b1, guest(PRIV_S));
  endtask

  // Sv48 under Sv48x4 with every cache cold: at most 24 reads
  task automatic deep_walk();
    new_guest_tables(4);
    map(1'b0, vs_root, 3, 64'h7F_4000_6000, 0, leaf_of(64'h2_0000_6000, SRWX), g_root, 4);
    map(1'b1, g_root, 3, 64'h2_0000_6000, 0, leaf_of(64'h9100_6000, URWX), 0, 0);
    set_guest(int'(SATP_MODE_SV48), vs_root, 3, int'(HGATP_MODE_SV48X4), g_root, 2);
    fence(SFENCE_GSTAGE, 0, 0, 0, 0, 0, 0);
    xaccess("Sv48 under Sv48x4", 0, 64'h7F_4000_6008, 1'b0, guest(PRIV_S));
    $display("tb_mmu_hyp: a cold Sv48 walk under Sv48x4 took %0d PTE reads", last_reads);
    expect_true(last_reads <= 24, $sformatf("Sv48 under Sv48x4 took %0d PTE reads", last_reads));
    expect_true(last_reads >= 8, $sformatf("Sv48 under Sv48x4 took only %0d PTE reads", last_reads));
    gct_csr.virt = 1'b1;
    refetch();
    fetch("guest fetch", 64'h7F_4000_6100);
    gct_csr.virt = 1'b0;
    refetch();
  endtask

  // H1: an entry made under vsatp Bare must not hit once the VS stage is on
  task automatic bare_switch();
    new_guest_tables(3);
    map(1'b1, g_root, 2, 64'h8020_0000, 0, leaf_of(64'h9200_0000, URWX), 0, 0);
    map(1'b0, vs_root, 2, 64'h8020_0000, 0, leaf_of(64'h1_0000_7000, URWX), g_root, 3);
    map(1'b1, g_root, 2, 64'h1_0000_7000, 0, leaf_of(64'h9300_7000, URWX), 0, 0);
    set_guest(int'(SATP_MODE_BARE), vs_root, 0, int'(HGATP_MODE_SV39X4), g_root, 4);
    fence(SFENCE_GSTAGE, 0, 0, 0, 0, 0, 0);
    gct_csr.virt = 1'b1;
    gct_csr.priv = PRIV_U;
    refetch();
    xaccess("H1 under vsatp Bare", 0, 64'h8020_0000, 1'b0, guest(PRIV_U));
    fetch("H1 fetch under vsatp Bare", 64'h8020_0040);
    set_guest(int'(SATP_MODE_SV39), vs_root, 0, int'(HGATP_MODE_SV39X4), g_root, 4);
    fence(SFENCE_GSTAGE, 0, 0, 0, 0, 0, 0);
    model.bare_switch();
    xaccess("H1 after vsatp Sv39", 0, 64'h8020_0000, 1'b0, guest(PRIV_U));
    fetch("H1 fetch after vsatp Sv39", 64'h8020_0040);
    gct_csr.virt = 1'b0;
    gct_csr.priv = PRIV_S;
    refetch();
  endtask

  // H2: pieces of a 2 MiB VS leaf over 4 KiB G-stage pages
  task automatic pieces();
    longint unsigned entry;
    new_guest_tables(3);
    entry = entry_of(1'b0, vs_root, 2, 64'h4000_0000, 1, g_root, 3);
    model.write(entry, leaf_of(64'h1_0020_0000, SRWX));
    for (int k = 0; k < 512; k += 1) begin
      map(1'b1, g_root, 2, 64'h1_0020_0000 + 64'h1000 * k, 0, leaf_of(64'h9400_0000 + 64'h1000 * k, URWX), 0, 0);
      map(1'b1, g_root, 2, 64'h1_0040_0000 + 64'h1000 * k, 0, leaf_of(64'h9500_0000 + 64'h1000 * k, URWX), 0, 0);
    end
    set_guest(int'(SATP_MODE_SV39), vs_root, 5, int'(HGATP_MODE_SV39X4), g_root, 5);
    fence(SFENCE_GSTAGE, 0, 0, 0, 0, 0, 0);
    xaccess("H2 piece 0x5000", 0, 64'h4000_5000, 1'b0, guest(PRIV_S));
    xaccess("H2 piece 0x12_3000", 1, 64'h4012_3000, 1'b0, guest(PRIV_S));
    xaccess("H2 piece 0x0", 0, 64'h4000_0000, 1'b0, guest(PRIV_S));
    begin
      scope_t scope;
      scope.kind = SCOPE_VS;
      scope.vmid = 5;
      scope.asid = 5;
      scope.is_global = 1'b0;
      scope.leaf = 1'b1;
      scope.va_base = 64'h4000_0000;
      scope.va_size = 64'h20_0000;
      model.change(entry, leaf_of(64'h1_0040_0000, SRWX), scope);
    end
    fence(SFENCE_GUEST, 1, 64'h4000_0000, 1, 5, 1, 5);
    xaccess("H2 piece 0x5000 after the fence", 0, 64'h4000_5000, 1'b0, guest(PRIV_S));
    xaccess("H2 piece 0x12_3000 after the fence", 1, 64'h4012_3000, 1'b0, guest(PRIV_S));
  endtask

  // One guest virtual page under two VMIDs, switched without a fence
  task automatic two_vmids();
    new_guest_tables(3);
    map(1'b0, vs_root, 2, 64'h4000_8000, 0, leaf_of(64'h1_0000_8000, SRWX), g_root, 3);
    map(1'b1, g_root, 2, 64'h1_0000_8000, 0, leaf_of(64'h9600_8000, URWX), 0, 0);
    map(1'b1, g_root_b, 2, vs_root, 0, leaf_of(vs_root, PTE_V | PTE_U | PTE_A | PTE_R), 0, 0);
    for (int l = 0; l < 3; l++) begin
      longint unsigned table_page;
      table_page = VS_POOL + 64'h1000 * l;
      map(1'b1, g_root_b, 2, table_page, 0, leaf_of(table_page, PTE_V | PTE_U | PTE_A | PTE_R), 0, 0);
    end
    map(1'b1, g_root_b, 2, 64'h1_0000_8000, 0, leaf_of(64'h9700_8000, URWX), 0, 0);
    set_guest(int'(SATP_MODE_SV39), vs_root, 1, int'(HGATP_MODE_SV39X4), g_root, 6);
    fence(SFENCE_GSTAGE, 0, 0, 0, 0, 0, 0);
    xaccess("VMID 6", 0, 64'h4000_8000, 1'b0, guest(PRIV_S));
    set_guest(int'(SATP_MODE_SV39), vs_root, 1, int'(HGATP_MODE_SV39X4), g_root_b, 7);
    xaccess("VMID 7", 0, 64'h4000_8000, 1'b0, guest(PRIV_S));
    xaccess("VMID 7 other pipe", 1, 64'h4000_8008, 1'b0, guest(PRIV_S));
    set_guest(int'(SATP_MODE_SV39), vs_root, 1, int'(HGATP_MODE_SV39X4), g_root, 6);
    xaccess("VMID 6 again", 1, 64'h4000_8000, 1'b0, guest(PRIV_S));
    fence(SFENCE_GSTAGE, 0, 0, 0, 0, 1, 7);
    xaccess("VMID 6 after a fence of VMID 7", 0, 64'h4000_8000, 1'b0, guest(PRIV_S));
  endtask

  // Host entries and guest entries of two VMIDs for the same 2 MiB and 1 GiB
  // pages, with one ASID, all in the superpage DTLB at once
  localparam longint unsigned MEGA_VA = 64'h4020_0000;
  localparam longint unsigned GIGA_VA = 64'h8000_0000;

  int unsigned superpage_hits;

  function automatic acc_ctx_t host_ctx();
    acc_ctx_t ctx;
    ctx.virt = 1'b0;
    ctx.priv = PRIV_S;
    ctx.hlvx = 1'b0;
    return ctx;
  endfunction

  task automatic superpage_access(string what, int pipe, bit virt, longint unsigned va,
                                  bit store);
    xaccess(what, pipe, va, store, virt ? guest(PRIV_S) : host_ctx());
    expect_true(!first_miss, $sformatf("%s: superpage lookup of %016h missed", what, va));
    superpage_hits++;
  endtask

  task automatic superpage_kinds();
    longint unsigned host_root;
    new_guest_tables(3);
    host_next = HOST_POOL;
    host_root = new_page(host_next, 64'h1000);

    // Host leaves
    map(1'b0, host_root, 2, MEGA_VA, 1, leaf_of(64'h9A20_0000, SRWX), 0, 0);
    map(1'b0, host_root, 2, GIGA_VA, 2, leaf_of(64'h1_4000_0000, SRWX), 0, 0);

    // VS-stage leaves, shared by both guests
    map(1'b0, vs_root, 2, MEGA_VA, 1, leaf_of(64'h1_0020_0000, SRWX), g_root, 3);
    map(1'b0, vs_root, 2, GIGA_VA, 2, leaf_of(64'h2_0000_0000, SRWX), g_root, 3);

    // G-stage leaves of VMID 10 and of VMID 11
    map(1'b1, g_root, 2, 64'h1_0020_0000, 1, leaf_of(64'h9C20_0000, URWX), 0, 0);
    map(1'b1, g_root, 2, 64'h2_0000_0000, 2, leaf_of(64'h1_8000_0000, URWX), 0, 0);
    for (int l = 0; l < 2; l++) begin
      longint unsigned table_page;
      table_page = VS_POOL + 64'h1000 * l;
      map(1'b1, g_root_b, 2, table_page, 0, leaf_of(table_page, PTE_V | PTE_U | PTE_A | PTE_R), 0, 0);
    end
    map(1'b1, g_root_b, 2, 64'h1_0020_0000, 1, leaf_of(64'h9E20_0000, URWX), 0, 0);
    map(1'b1, g_root_b, 2, 64'h2_0000_0000, 2, leaf_of(64'h1_C000_0000, URWX), 0, 0);

    @(posedge clk);
    gct_csr.satp_mode <= SATP_MODE_SV39;
    gct_csr.satp_asid <= ASID_W'(3);
    gct_csr.satp_ppn  <= SATP_PPN_W'(host_root >> 12);
    set_guest(int'(SATP_MODE_SV39), vs_root, 3, int'(HGATP_MODE_SV39X4), g_root, 10);
    fence(SFENCE_HOST, 0, 0, 0, 0, 0, 0);
    fence(SFENCE_GSTAGE, 0, 0, 0, 0, 0, 0);

    // Six entries, each made by its own walk
    xaccess("host 2 MiB fill", 0, MEGA_VA + 64'h1_2340, 1'b0, host_ctx());
    xaccess("host 1 GiB fill", 1, GIGA_VA + 64'h1234_5678, 1'b0, host_ctx());
    xaccess("VMID 10 2 MiB fill", 1, MEGA_VA + 64'h5_6780, 1'b0, guest(PRIV_S));
    xaccess("VMID 10 1 GiB fill", 0, GIGA_VA + 64'h0765_4320, 1'b0, guest(PRIV_S));
    set_guest(int'(SATP_MODE_SV39), vs_root, 3, int'(HGATP_MODE_SV39X4), g_root_b, 11);
    xaccess("VMID 11 2 MiB fill", 0, MEGA_VA + 64'h9_ABC0, 1'b0, guest(PRIV_S));
    xaccess("VMID 11 1 GiB fill", 1, GIGA_VA + 64'h2468_ACE0, 1'b0, guest(PRIV_S));

    // Interleaved hits of each kind on both pipes, each in its own entry
    for (int round = 0; round < 3; round++) begin
      longint unsigned offset;
      offset = 64'h1000 * (round * 37 + 5) + 64'h8 * round;
      set_guest(int'(SATP_MODE_SV39), vs_root, 3, int'(HGATP_MODE_SV39X4), g_root, 10);
      superpage_access("host 2 MiB after VMID 10", round % 2, 1'b0, MEGA_VA + offset, 1'b0);
      superpage_access("VMID 10 2 MiB after host", 1 - round % 2, 1'b1, MEGA_VA + offset, 1'b0);
      superpage_access("VMID 10 1 GiB", round % 2, 1'b1, GIGA_VA + (offset << 9), 1'b1);
      superpage_access("host 1 GiB after VMID 10", 1 - round % 2, 1'b0, GIGA_VA + (offset << 9),
                       1'b1);
      superpage_access("VMID 10 2 MiB after host 1 GiB", round % 2, 1'b1, MEGA_VA + offset + 64'h10,
                       1'b1);
      set_guest(int'(SATP_MODE_SV39), vs_root, 3, int'(HGATP_MODE_SV39X4), g_root_b, 11);
      superpage_access("VMID 11 2 MiB after VMID 10", round % 2, 1'b1, MEGA_VA + offset, 1'b0);
      superpage_access("host 2 MiB after VMID 11", 1 - round % 2, 1'b0, MEGA_VA + offset + 64'h20,
                       1'b1);
      superpage_access("VMID 11 1 GiB after host", round % 2, 1'b1, GIGA_VA + (offset << 9), 1'b0);
      superpage_access("host 1 GiB after VMID 11", round % 2, 1'b0, GIGA_VA + (offset << 9) + 64'h8,
                       1'b0);
      superpage_access("VMID 11 2 MiB after host 1 GiB", 1 - round % 2, 1'b1,
                       MEGA_VA + offset + 64'h18, 1'b1);
    end

    // The host ASID and satp go back as the later cases expect them
    @(posedge clk);
    gct_csr.satp_mode <= SATP_MODE_BARE;
    gct_csr.satp_asid <= '0;
    gct_csr.satp_ppn  <= '0;
    refetch();
    fence(SFENCE_HOST, 0, 0, 0, 0, 0, 0);
  endtask

  // Two walks that end in the same cycle. The fill stage takes walker 0
  // first, and walker 1 must hold its result until its own turn. A guest
  // walk under vsatp Bare whose G-stage leaf is in the L2 TLB ends with its
  // first lookup and makes no read, so sweeping its start over a cold host
  // walk makes the two ends meet. A guest fence drops the guest entry and
  // leaves the G-stage leaf.
  int unsigned both_done;

  always @(posedge clk) begin
    if (rst_n && (&dut.u_miss.walker_done)) begin
      both_done++;
    end
  end

  task automatic walks_done_together();
    longint unsigned host_root;
    new_guest_tables(3);
    host_next = HOST_POOL;
    host_root = new_page(host_next, 64'h1000);
    for (int page = 0; page < 8; page++) begin
      map(1'b0, host_root, 2, 64'h4010_0000 + 64'h1000 * page, 0,
          leaf_of(64'h9B10_0000 + 64'h1000 * page, SRWX), 0, 0);
    end
    for (int delay = 0; delay < 32; delay++) begin
      map(1'b1, g_root, 2, 64'h8030_0000 + 64'h1000 * delay, 0,
          leaf_of(64'h9D30_0000 + 64'h1000 * delay, URWX), 0, 0);
    end
    @(posedge clk);
    gct_csr.satp_mode <= SATP_MODE_SV39;
    gct_csr.satp_asid <= ASID_W'(4);
    gct_csr.satp_ppn  <= SATP_PPN_W'(host_root >> 12);
    set_guest(int'(SATP_MODE_BARE), vs_root, 0, int'(HGATP_MODE_SV39X4), g_root, 12);
    fence(SFENCE_GSTAGE, 0, 0, 0, 0, 0, 0);
    for (int delay = 0; delay < 32; delay++) begin
      xaccess("guest page under vsatp Bare", 1, 64'h8030_0000 + 64'h1000 * delay, 1'b0,
              guest(PRIV_S));
    end

    both_done = 0;
    for (int delay = 0; delay < 32; delay++) begin
      fence(SFENCE_HOST, 0, 0, 0, 0, 0, 0);
      fence(SFENCE_GUEST, 0, 0, 0, 0, 1, 12);
      fork
        xaccess("host walk beside a guest walk under vsatp Bare", 0,
                64'h4010_0000 + 64'h1000 * (delay % 8), 1'b0, host_ctx());
        begin
          repeat (delay) @(posedge clk);
          xaccess($sformatf("guest walk under vsatp Bare started %0d cycles after a host walk",
                            delay), 1, 64'h8030_0000 + 64'h1000 * delay, 1'b0, guest(PRIV_S));
        end
      join
    end
    $display("tb_mmu_hyp: both walkers done in %0d cycles", both_done);
    expect_true(both_done != 0, "the two walks never ended in the same cycle");

    @(posedge clk);
    gct_csr.satp_mode <= SATP_MODE_BARE;
    gct_csr.satp_asid <= '0;
    gct_csr.satp_ppn  <= '0;
    refetch();
    fence(SFENCE_HOST, 0, 0, 0, 0, 0, 0);
  endtask

  // A fence, or a reset, after each read of a nested walk, with the leaf of
  // the stage it orders changed before it. Each VS table and the final page
  // lie in a region of their own under the G-stage root, so no G-stage PTE
  // is shared between the G-stage walks and a cold walk makes every read,
  // 15 for Sv39 under Sv39x4 and 24 for Sv48 under Sv48x4. Every
  // (kind, read) point is therefore reachable and each must land.
  localparam longint unsigned WALK_VA = 64'h4000_9000;
  localparam int              FENCE_KINDS = 5;
  localparam string           FENCE_NAMES [FENCE_KINDS] = '{
    "guest fence", "G-stage fence of one VMID", "host fence", "G-stage fence of every VMID",
    "reset"
  };

  longint unsigned walk_gpa;
  longint unsigned walk_vs_leaf;
  longint unsigned walk_g_leaf;
  int unsigned     fences_in_walk;
  int unsigned     fences_missed;

  function automatic int full_walk_reads(bit sv48);
    return sv48 ? 24 : 15;
  endfunction

  function automatic void spread_tables(int levels);
    int              shift;
    longint unsigned table_gpa  [4];
    longint unsigned table_host [4];
    longint unsigned index;
    new_guest_tables(levels);
    shift = (levels == 4) ? 39 : 30;
    walk_gpa = (64'd8 << shift) + 64'h9000;
    for (int l = 0; l < levels; l++) begin
      table_gpa[l]  = 64'(l + 4) << shift;
      table_host[l] = new_page(vs_next, 64'h1000);
      map(1'b1, g_root, levels - 1, table_gpa[l], 0,
          leaf_of(table_host[l], PTE_V | PTE_U | PTE_A | PTE_R), 0, 0);
    end
    for (int l = levels - 1; l > 0; l--) begin
      index = (WALK_VA >> (12 + 9 * l)) & 64'h1FF;
      model.write(table_host[l] + (index << 3), leaf_of(table_gpa[l-1], PTE_V));
    end
    walk_vs_leaf = table_host[0] + (((WALK_VA >> 12) & 64'h1FF) << 3);
    model.write(walk_vs_leaf, leaf_of(walk_gpa, SRWX));
    walk_g_leaf = entry_of(1'b1, g_root, levels - 1, walk_gpa, 0, 0, 0);
    model.write(walk_g_leaf, leaf_of(64'h9800_9000, URWX));
    map(1'b1, g_root, levels - 1, walk_gpa + 64'h1000, 0, leaf_of(64'h9900_A000, URWX), 0, 0);
    vs_root = table_gpa[levels-1];
  endfunction

  task automatic start_spread_walk(bit sv48);
    spread_tables(sv48 ? 4 : 3);
    set_guest(sv48 ? int'(SATP_MODE_SV48) : int'(SATP_MODE_SV39), vs_root, 2,
              sv48 ? int'(HGATP_MODE_SV48X4) : int'(HGATP_MODE_SV39X4), g_root, 9);
    fence(SFENCE_GSTAGE, 0, 0, 0, 0, 0, 0);
  endtask

  // The cold walk with nothing in its way
  task automatic spread_walk(bit sv48);
    start_spread_walk(sv48);
    xaccess($sformatf("cold Sv%0d walk over spread tables", sv48 ? 48 : 39), 0, WALK_VA, 1'b0,
            guest(PRIV_S));
    expect_true(last_reads == full_walk_reads(sv48),
                $sformatf("a cold Sv%0d walk over spread tables made %0d reads, expected %0d",
                          sv48 ? 48 : 39, last_reads, full_walk_reads(sv48)));
  endtask

  task automatic fence_in_walk(int kind, int at_read, bit sv48);
    scope_t    scope;
    tlb_resp_t answer;
    int        seen;
    bit        open;
    start_spread_walk(sv48);
    read_latency = 12;
    walk_reads = 0;
    fork
      lookup(0, WALK_VA, 1'b0, guest(PRIV_S), answer);
      begin
        for (int waited = 0; (walk_reads < at_read) && (waited < 2000); waited++) begin
          @(negedge clk);
        end
        seen = walk_reads;
        open = pending_valid[0] || pending_valid[1];
        if ((seen == at_read) && open) begin
          fences_in_walk++;
        end else begin
          fences_missed++;
          errors++;
          $display("MISMATCH %s at read %0d of an Sv%0d walk met read %0d with %s read open",
                   FENCE_NAMES[kind], at_read, sv48 ? 48 : 39, seen, open ? "a" : "no");
        end
        scope.asid = 2;
        scope.vmid = 9;
        scope.is_global = 1'b0;
        scope.leaf = 1'b1;
        case (kind)
          0: begin
            scope.kind = SCOPE_VS;
            scope.va_base = WALK_VA;
            scope.va_size = 64'h1000;
            model.change(walk_vs_leaf, leaf_of(walk_gpa + 64'h1000, SRWX), scope);
            fence(SFENCE_GUEST, 1, WALK_VA, 1, 2, 1, 9);
          end
          1, 3: begin
            scope.kind = SCOPE_GSTAGE;
            scope.va_base = walk_gpa;
            scope.va_size = 64'h1000;
            model.change(walk_g_leaf, leaf_of(64'h9A00_9000, URWX), scope);
            fence(SFENCE_GSTAGE, 1, walk_gpa, 0, 0, kind == 1, 9);
          end
          2: fence(SFENCE_HOST, 0, 0, 0, 0, 0, 0);
          default: begin
            reset_dut();
          end
        endcase
      end
    join
    if (fill) begin
      @(negedge clk);
    end
    repeat (40) @(posedge clk);
    read_latency = 3;
    xaccess($sformatf("after a %s at read %0d of an Sv%0d walk", FENCE_NAMES[kind], at_read,
                      sv48 ? 48 : 39), 0, WALK_VA, 1'b0, guest(PRIV_S));
  endtask

  // ==========================================================================
  // LEAVES ABOVE 48 BITS
  // ==========================================================================
  // A leaf of the last stage whose page lies above the physical range takes
  // the access fault only when it allows the access. Each case gives the
  // cause of the privileged specification, which the model must agree with.
  localparam longint unsigned WIDE_PA = 64'h1_0000_0000_0000;

  typedef enum int {
    WIDE_LOAD,
    WIDE_STORE,
    WIDE_FETCH
  } wide_kind_e;

  function automatic acc_ctx_t host_at(priv_e priv);
    acc_ctx_t ctx;
    ctx.virt = 1'b0;
    ctx.priv = priv;
    ctx.hlvx = 1'b0;
    return ctx;
  endfunction

  task automatic wide_case(string what, int pipe, longint unsigned va, wide_kind_e kind,
                           acc_ctx_t ctx, int want);
    access_kind_e access;
    translation_t wanted;
    access = (kind == WIDE_FETCH) ? ACCESS_FETCH : (kind == WIDE_STORE) ? ACCESS_STORE : ACCESS_LOAD;
    wanted = model.translate(va, access, state_of(ctx), kind != WIDE_FETCH);
    expect_true((wanted.kind != RESULT_OK)
                && (enc_mmu_model::exception_cause(access, wanted.kind) == want),
                $sformatf("%s: model gives kind %0d for %016h, specification cause %0d", what,
                          wanted.kind, va, want));
    if (kind == WIDE_FETCH) begin
      fetch(what, va);
    end else begin
      xaccess(what, pipe, va, kind == WIDE_STORE, ctx);
    end
  endtask

  // Host leaves of every level and refusal, Sv39 or Sv48
  task automatic wide_host(bit sv48);
    longint unsigned host_root;
    int              top;
    string           name;
    new_guest_tables(3);
    host_next = HOST_POOL;
    host_root = new_page(host_next, 64'h1000);
    top  = sv48 ? 3 : 2;
    name = sv48 ? "Sv48 leaf above 48 bits" : "Sv39 leaf above 48 bits";

    map(1'b0, host_root, top, 64'h4200_0000, 0, leaf_of(WIDE_PA, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D), 0, 0);
    map(1'b0, host_root, top, 64'h4200_1000, 0, leaf_of(WIDE_PA, PTE_V | PTE_R | PTE_A | PTE_D), 0, 0);
    map(1'b0, host_root, top, 64'h4200_2000, 0, leaf_of(WIDE_PA, PTE_V | PTE_X | PTE_A), 0, 0);
    map(1'b0, host_root, top, 64'h4200_3000, 0, leaf_of(WIDE_PA, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A), 0, 0);
    map(1'b0, host_root, top, 64'h4200_4000, 0, leaf_of(WIDE_PA, PTE_V | PTE_R | PTE_W | PTE_X | PTE_D), 0, 0);
    map(1'b0, host_root, top, 64'h4200_5000, 0, leaf_of(WIDE_PA, URWX), 0, 0);
    map(1'b0, host_root, top, 64'h4200_6000, 0, leaf_of(WIDE_PA, SRWX), 0, 0);
    map(1'b0, host_root, top, 64'h4240_0000, 1, leaf_of(WIDE_PA, PTE_V | PTE_R | PTE_A | PTE_D), 0, 0);
    map(1'b0, host_root, top, 64'h1_0000_0000, 2, leaf_of(WIDE_PA, PTE_V | PTE_X | PTE_A), 0, 0);
    if (sv48) begin
      map(1'b0, host_root, top, 64'h0100_0000_0000, 3, leaf_of(WIDE_PA, PTE_V | PTE_R | PTE_W | PTE_A), 0, 0);
    end

    @(posedge clk);
    gct_csr.satp_mode <= sv48 ? SATP_MODE_SV48 : SATP_MODE_SV39;
    gct_csr.satp_asid <= ASID_W'(7);
    gct_csr.satp_ppn  <= SATP_PPN_W'(host_root >> 12);
    gct_csr.virt      <= 1'b0;
    gct_csr.priv      <= PRIV_S;
    gct_csr.ls_priv   <= PRIV_S;
    refetch();
    fence(SFENCE_HOST, 0, 0, 0, 0, 0, 0);

    wide_case({name, ", X clear"}, 0, 64'h4200_0000, WIDE_FETCH, host_at(PRIV_S), 12);
    wide_case({name, ", X clear"}, 0, 64'h4200_0008, WIDE_LOAD, host_at(PRIV_S), 5);
    wide_case({name, ", X clear"}, 1, 64'h4200_0010, WIDE_STORE, host_at(PRIV_S), 7);
    wide_case({name, ", W clear"}, 0, 64'h4200_1000, WIDE_STORE, host_at(PRIV_S), 15);
    wide_case({name, ", W clear"}, 1, 64'h4200_1008, WIDE_LOAD, host_at(PRIV_S), 5);
    wide_case({name, ", R clear"}, 0, 64'h4200_2000, WIDE_LOAD, host_at(PRIV_S), 13);
    wide_case({name, ", R clear"}, 1, 64'h4200_2008, WIDE_STORE, host_at(PRIV_S), 15);
    wide_case({name, ", R clear"}, 0, 64'h4200_2000, WIDE_FETCH, host_at(PRIV_S), 1);
    gct_csr.mxr = 1'b1;
    refetch();
    wide_case({name, ", R clear, MXR"}, 1, 64'h4200_2010, WIDE_LOAD, host_at(PRIV_S), 5);
    gct_csr.mxr = 1'b0;
    refetch();
    wide_case({name, ", D clear"}, 0, 64'h4200_3000, WIDE_STORE, host_at(PRIV_S), 15);
    wide_case({name, ", D clear"}, 1, 64'h4200_3008, WIDE_LOAD, host_at(PRIV_S), 5);
    wide_case({name, ", A clear"}, 0, 64'h4200_4000, WIDE_LOAD, host_at(PRIV_S), 13);
    wide_case({name, ", A clear"}, 0, 64'h4200_4000, WIDE_FETCH, host_at(PRIV_S), 12);
    wide_case({name, ", U page from S"}, 0, 64'h4200_5000, WIDE_LOAD, host_at(PRIV_S), 13);
    wide_case({name, ", U page from S"}, 1, 64'h4200_5008, WIDE_STORE, host_at(PRIV_S), 15);
    gct_csr.sum = 1'b1;
    refetch();
    wide_case({name, ", U page from S, SUM"}, 0, 64'h4200_5010, WIDE_LOAD, host_at(PRIV_S), 5);
    wide_case({name, ", U page from S, SUM"}, 0, 64'h4200_5000, WIDE_FETCH, host_at(PRIV_S), 12);
    gct_csr.sum = 1'b0;
    gct_csr.priv = PRIV_U;
    gct_csr.ls_priv = PRIV_U;
    refetch();
    wide_case({name, ", U page from U"}, 1, 64'h4200_5018, WIDE_STORE, host_at(PRIV_U), 7);
    wide_case({name, ", U page from U"}, 0, 64'h4200_5000, WIDE_FETCH, host_at(PRIV_U), 1);
    wide_case({name, ", S page from U"}, 0, 64'h4200_6000, WIDE_LOAD, host_at(PRIV_U), 13);
    wide_case({name, ", S page from U"}, 0, 64'h4200_6000, WIDE_FETCH, host_at(PRIV_U), 12);
    gct_csr.priv = PRIV_S;
    gct_csr.ls_priv = PRIV_S;
    refetch();
    wide_case({name, ", 2 MiB, W clear"}, 0, 64'h4248_0000, WIDE_STORE, host_at(PRIV_S), 15);
    wide_case({name, ", 2 MiB, X clear"}, 0, 64'h4250_0000, WIDE_FETCH, host_at(PRIV_S), 12);
    wide_case({name, ", 1 GiB, R clear"}, 1, 64'h1_2000_0000, WIDE_LOAD, host_at(PRIV_S), 13);
    wide_case({name, ", 1 GiB, R clear"}, 0, 64'h1_3000_0000, WIDE_FETCH, host_at(PRIV_S), 1);
    if (sv48) begin
      wide_case({name, ", 512 GiB, D clear"}, 0, 64'h0100_0000_1000, WIDE_STORE, host_at(PRIV_S), 15);
      wide_case({name, ", 512 GiB, D clear"}, 1, 64'h0100_0000_2000, WIDE_LOAD, host_at(PRIV_S), 5);
    end

    @(posedge clk);
    gct_csr.satp_mode <= SATP_MODE_BARE;
    gct_csr.satp_asid <= '0;
    gct_csr.satp_ppn  <= '0;
    refetch();
    fence(SFENCE_HOST, 0, 0, 0, 0, 0, 0);
  endtask

  // Guest leaves: the VS-stage leaf under hgatp Bare, and the G-stage leaf,
  // whose refusals are guest-page faults
  task automatic wide_guest();
    new_guest_tables(3);
    map(1'b0, vs_root, 2, 64'h4300_0000, 0, leaf_of(WIDE_PA, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D), g_root, 0);
    map(1'b0, vs_root, 2, 64'h4300_1000, 0, leaf_of(WIDE_PA, PTE_V | PTE_R | PTE_A | PTE_D), g_root, 0);
    map(1'b0, vs_root, 2, 64'h4300_2000, 0, leaf_of(WIDE_PA, PTE_V | PTE_X | PTE_A), g_root, 0);
    map(1'b0, vs_root, 2, 64'h4300_3000, 0, leaf_of(WIDE_PA, URWX), g_root, 0);
    set_guest(int'(SATP_MODE_SV39), vs_root, 4, int'(SATP_MODE_BARE), g_root, 2);
    fence(SFENCE_GSTAGE, 0, 0, 0, 0, 0, 0);
    gct_csr.virt = 1'b1;
    refetch();
    wide_case("VS leaf above 48 bits, X clear", 0, 64'h4300_0000, WIDE_FETCH, guest(PRIV_S), 12);
    wide_case("VS leaf above 48 bits, X clear", 0, 64'h4300_0008, WIDE_LOAD, guest(PRIV_S), 5);
    wide_case("VS leaf above 48 bits, W clear", 1, 64'h4300_1000, WIDE_STORE, guest(PRIV_S), 15);
    wide_case("VS leaf above 48 bits, R clear", 0, 64'h4300_2000, WIDE_LOAD, guest(PRIV_S), 13);
    wide_case("VS leaf above 48 bits, R clear", 0, 64'h4300_2000, WIDE_FETCH, guest(PRIV_S), 1);
    wide_case("VS leaf above 48 bits, U page from VS", 1, 64'h4300_3000, WIDE_STORE, guest(PRIV_S),
              15);
    gct_csr.virt = 1'b0;
    refetch();

    new_guest_tables(3);
    for (int page = 0; page < 4; page++) begin
      map(1'b0, vs_root, 2, 64'h4400_0000 + 64'h1000 * page, 0,
          leaf_of(64'h1_0000_E000 + 64'h1000 * page, SRWX), g_root, 3);
    end
    map(1'b1, g_root, 2, 64'h1_0000_E000, 0, leaf_of(WIDE_PA, PTE_V | PTE_U | PTE_R | PTE_A), 0, 0);
    map(1'b1, g_root, 2, 64'h1_0000_F000, 0, leaf_of(WIDE_PA, PTE_V | PTE_U | PTE_X | PTE_A), 0, 0);
    map(1'b1, g_root, 2, 64'h1_0001_0000, 0,
        leaf_of(WIDE_PA, PTE_V | PTE_U | PTE_R | PTE_W | PTE_A), 0, 0);
    map(1'b1, g_root, 2, 64'h1_0001_1000, 0, leaf_of(WIDE_PA, SRWX), 0, 0);
    set_guest(int'(SATP_MODE_SV39), vs_root, 4, int'(HGATP_MODE_SV39X4), g_root, 3);
    fence(SFENCE_GSTAGE, 0, 0, 0, 0, 0, 0);
    gct_csr.virt = 1'b1;
    refetch();
    wide_case("G leaf above 48 bits, X clear", 0, 64'h4400_0000, WIDE_FETCH, guest(PRIV_S), 20);
    wide_case("G leaf above 48 bits, X clear", 0, 64'h4400_0008, WIDE_LOAD, guest(PRIV_S), 5);
    wide_case("G leaf above 48 bits, R clear", 1, 64'h4400_1000, WIDE_LOAD, guest(PRIV_S), 21);
    wide_case("G leaf above 48 bits, R clear", 0, 64'h4400_1000, WIDE_FETCH, guest(PRIV_S), 1);
    wide_case("G leaf above 48 bits, D clear", 0, 64'h4400_2000, WIDE_STORE, guest(PRIV_S), 23);
    wide_case("G leaf above 48 bits, U clear", 1, 64'h4400_3000, WIDE_LOAD, guest(PRIV_S), 21);
    gct_csr.virt = 1'b0;
    refetch();
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    model = new();
    errors = 0;
    checks = 0;
    cycle = 0;
    fences_in_walk = 0;
    fences_missed = 0;
    superpage_hits = 0;
    read_latency = 3;
    walk_reads = 0;
    rst_n = 1'b0;
    gct_csr = '0;
    gct_csr.priv = PRIV_S;
    gct_csr.ls_priv = PRIV_S;
    gct_csr.spvp = 1'b1;
    gct_flush = '0;
    csr_bus = '0;
    sfence = '0;
    req = '0;
    itlb_req = '0;
    fetch_pmp = '0;
    host_next = HOST_POOL;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    csr_write(CSR_PMPADDR0, 64'h003F_FFFF_FFFF_FFFF);
    csr_write(CSR_PMPCFG0, 64'h1F);

    basic_cases();
    deep_walk();
    bare_switch();
    pieces();
    two_vmids();
    superpage_kinds();
    walks_done_together();
    wide_host(1'b0);
    wide_host(1'b1);
    wide_guest();
    spread_walk(1'b0);
    spread_walk(1'b1);
    for (int kind = 0; kind < FENCE_KINDS; kind++) begin
      for (int at_read = 1; at_read <= full_walk_reads(1'b0); at_read++) begin
        fence_in_walk(kind, at_read, 1'b0);
      end
      for (int at_read = 1; at_read <= full_walk_reads(1'b1); at_read++) begin
        fence_in_walk(kind, at_read, 1'b1);
      end
    end

    expect_true(superpage_hits == 30, $sformatf("%0d superpage hits of host and guest entries",
                                                superpage_hits));
    $display("tb_mmu_hyp: %0d checks, %0d errors, %0d fences or resets at their chosen read of a nested walk (%0d missed), %0d superpage hits beside entries of another kind or VMID",
             checks, errors, fences_in_walk, fences_missed, superpage_hits);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

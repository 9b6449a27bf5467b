// Guest lookups of the MMU: kinds, VMIDs, both stages' permissions, fault records and fences.
module tb_mmu_guest;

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

  initial begin
    #2000000;
    $display("tb: watchdog");
    $display("TEST FAILED");
    $finish;
  end

  // ==========================================================================
  // DUT
  // ==========================================================================
  csr_state_t                   gct_csr;
  flush_t                       gct_flush;
  csr_bus_t                     csr_bus;
  xlen_t                        csr_rdata;
  sfence_t                      sfence;
  logic                         sfence_done;
  sfence_t                      ifu_sfence;
  tlb_req_t  [NUM_LS_PIPES-1:0] req;
  tlb_resp_t [NUM_LS_PIPES-1:0] resp;
  logic                         fill;
  walk_req_t                    walk_req;
  walk_resp_t                   walk_resp;
  itlb_req_t                    itlb_req;
  itlb_fill_t                   itlb_fill;
  pmp_req_t                     fetch_pmp;
  logic [FETCH_GRANULES-1:0]    fetch_fault;

  // No PTE read is ever taken, so walks never end and every fill below is
  // the testbench's own
  enc_mmu dut (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .gct_csr_i            (gct_csr),
    .gct_flush_i          (gct_flush),
    .gct_mmu_csr_i        (csr_bus),
    .mmu_gct_csr_rdata_o  (csr_rdata),
    .gct_mmu_sfence_i     (sfence),
    .mmu_gct_sfence_done_o(sfence_done),
    .mmu_ifu_sfence_o     (ifu_sfence),
    .lsu_mmu_req_i        (req),
    .mmu_lsu_resp_o       (resp),
    .mmu_lsu_fill_o       (fill),
    .mmu_lsu_walk_req_o   (walk_req),
    .lsu_mmu_walk_ready_i (1'b0),
    .lsu_mmu_walk_resp_i  (walk_resp),
    .ifu_mmu_itlb_req_i   (itlb_req),
    .mmu_ifu_itlb_fill_o  (itlb_fill),
    .ifu_mmu_pmp_i        (fetch_pmp),
    .mmu_ifu_pmp_fault_o  (fetch_fault)
  );

  assign walk_resp = '0;

  // ==========================================================================
  // FILLS
  // ==========================================================================
  localparam int unsigned HOST_ASID = 1;
  localparam int unsigned GUEST_ASID = 2;
  localparam int unsigned VMID = 7;

  localparam perm_t PERM_ALL = '{r: 1'b1, w: 1'b1, x: 1'b1, u: 1'b0, d: 1'b1};
  localparam gperm_t GPERM_ALL = '{r: 1'b1, w: 1'b1, x: 1'b1, d: 1'b1};

  leaf_t   fill_leaf;
  result_e fill_result;
  gfault_t fill_gfault;
  logic [NUM_SLOTS-1:0] fill_slots;

  // The walk side's fill stage is driven for one cycle
  task automatic put_fill(logic [NUM_SLOTS-1:0] slots);
    @(posedge clk);
    fill_slots = slots;
    force dut.fill_valid  = 1'b1;
    force dut.fill_result = fill_result;
    force dut.fill_leaf   = fill_leaf;
    force dut.fill_gfault = fill_gfault;
    force dut.fill_slots  = fill_slots;
    force dut.fill_vaddr  = vaddr_t'(fill_leaf.vpn) << 12;
    @(posedge clk);
    release dut.fill_valid;
    release dut.fill_result;
    release dut.fill_leaf;
    release dut.fill_gfault;
    release dut.fill_slots;
    release dut.fill_vaddr;
  endtask

  task automatic fill_page(longint unsigned va, longint unsigned pa, page_size_e size, bit guest,
                           int vmid, perm_t perm, gperm_t gperm, bit piece);
    fill_leaf       = '0;
    fill_leaf.vpn   = vpn_t'(va >> 12);
    fill_leaf.kind  = guest ? KIND_GUEST : KIND_HOST;
    fill_leaf.vmid  = vmid_t'(vmid);
    fill_leaf.asid  = asid_t'(guest ? GUEST_ASID : HOST_ASID);
    fill_leaf.ppn   = ppn_t'(pa >> 12);
    fill_leaf.size  = size;
    fill_leaf.perm  = perm;
    fill_leaf.gperm = gperm;
    fill_leaf.piece = piece;
    fill_result     = RESULT_LEAF;
    fill_gfault     = '0;
    put_fill(NUM_SLOTS'(1) << SLOT_LS0);
  endtask

  // ==========================================================================
  // LOOKUPS
  // ==========================================================================
  acc_ctx_t ctx;

  task automatic lookup(longint unsigned va, bit store, output tlb_resp_t answer,
                        output miss_req_t miss);
    @(posedge clk);
    req[0].valid <= 1'b1;
    req[0].vaddr <= va;
    req[0].store <= store;
    req[0].size  <= SIZE_D;
    req[0].ctx   <= ctx;
    @(posedge clk);
    req[0] <= '0;
    @(posedge clk);
    @(negedge clk);
    answer = resp[0];
    miss   = dut.ls_miss_req[0];
  endtask

  // Expected outcome: a hit at pa, a miss (refused or not) or a fault
  typedef enum {
    HIT,
    MISS,
    REFUSED,
    FAULT
  } outcome_e;

  task automatic expect_access(string what, longint unsigned va, bit store, outcome_e want,
                               longint unsigned pa = 0, exc_cause_e cause = EXC_LOAD_PAGE);
    tlb_resp_t answer;
    miss_req_t miss;
    bit        ok;
    lookup(va, store, answer, miss);
    checks++;
    unique case (want)
      HIT:     ok = !answer.miss && !answer.exc.valid && (answer.paddr == 48'(pa));
      MISS:    ok = answer.miss && !miss.gstage_refused;
      REFUSED: ok = answer.miss && miss.gstage_refused && (miss.ctx.kind == KIND_GUEST);
      default: ok = !answer.miss && answer.exc.valid && (answer.exc.cause == cause);
    endcase
    if (answer.miss && (miss.vpn != vpn_t'(va >> 12))) begin
      ok = 1'b0;
    end
    if (!ok) begin
      errors++;
      $error("%s: va %016h miss %0d refused %0d exc %0d cause %0d pa %012h, expected %s",
             what, va, answer.miss, miss.gstage_refused, answer.exc.valid, answer.exc.cause,
             answer.paddr, want.name());
    end
  endtask

  task automatic expect_htrap(string what, longint unsigned va, bit store, exc_cause_e cause,
                              bit pte_read, longint unsigned gpa_shift);
    tlb_resp_t answer;
    miss_req_t miss;
    lookup(va, store, answer, miss);
    checks++;
    if (answer.miss || !answer.exc.valid || (answer.exc.cause != cause)
        || (answer.htrap.pte_read != pte_read) || (answer.htrap.gpa_shift != gpa_shift)) begin
      errors++;
      $error("%s: va %016h exc %0d cause %0d pte_read %0d gpa_shift %016h", what, va,
             answer.exc.valid, answer.exc.cause, answer.htrap.pte_read, answer.htrap.gpa_shift);
    end
  endtask

  task automatic as_host(priv_e priv);
    ctx                 = '{virt: 1'b0, priv: priv, hlvx: 1'b0};
    gct_csr.ls_priv     = priv;
    gct_csr.ls_virt     = 1'b0;
  endtask

  task automatic as_guest(priv_e priv, bit hlvx = 1'b0);
    ctx                 = '{virt: 1'b1, priv: priv, hlvx: hlvx};
    gct_csr.ls_priv     = priv;
    gct_csr.ls_virt     = 1'b1;
  endtask

  task automatic fence(sfence_kind_e kind, bit has_addr, longint unsigned va, bit has_asid,
                       int asid, bit has_vmid, int vmid);
    int waited;
    @(posedge clk);
    sfence.valid    <= 1'b1;
    sfence.kind     <= kind;
    sfence.has_addr <= has_addr;
    sfence.vaddr    <= va;
    sfence.has_asid <= has_asid;
    sfence.asid     <= ASID_W'(asid);
    sfence.has_vmid <= has_vmid;
    sfence.vmid     <= VMID_W'(vmid);
    @(posedge clk);
    sfence <= '0;
    waited = 0;
    @(negedge clk);
    while (!sfence_done && (waited < 1000)) begin
      @(negedge clk);
      waited++;
    end
    checks++;
    if (!sfence_done) begin
      errors++;
      $error("fence never done");
    end
  endtask

  // A fence withdraws the misses in flight; flush them out of the way
  task automatic settle();
    repeat (4) @(posedge clk);
  endtask

  // ==========================================================================
  // RANDOM LOOKUPS AGAINST A MODEL OF THE ENTRIES
  // ==========================================================================
  // The model keeps every entry that may still be cached, by the fence
  // rules of the specification. A miss is always allowed, since an entry
  // may have been replaced. A hit or a refusal must be the outcome of one of
  // the model's entries that matches the access.
  typedef struct {
    bit              live;
    bit              guest;
    int              vmid;
    int              asid;
    bit              g;
    bit              piece;
    page_size_e      size;
    longint unsigned va;
    longint unsigned pa;
    perm_t           perm;
    gperm_t          gperm;
  } model_entry_t;

  model_entry_t    model[$];
  longint unsigned req_va;
  longint unsigned next_pa;
  int              random_hits;
  int              random_refusals;
  int              random_faults;

  function automatic longint unsigned page_bytes(page_size_e size);
    unique case (size)
      PAGE_4K: return 64'h1000;
      PAGE_2M: return 64'h20_0000;
      default: return 64'h4000_0000;
    endcase
  endfunction

  function automatic bit holds(model_entry_t e, longint unsigned va);
    return (va & ~(page_bytes(e.size) - 1)) == e.va;
  endfunction

  function automatic longint unsigned random_va();
    longint unsigned va;
    va = 64'h4000_0000 + 64'($urandom % 4) * 64'h20_0000 + 64'($urandom % 16) * 64'h1000
         + 64'($urandom % 512) * 8;
    if ($urandom % 8 == 0) begin
      va = va + 64'h4000_0000;
    end
    return va;
  endfunction

  // Outcome of an access through one entry, from the specification's rules
  function automatic outcome_e entry_outcome(model_entry_t e, bit store, output longint unsigned pa);
    bit vs_ok;
    bit g_ok;
    bit mxr;
    bit sum;
    pa = e.pa | (req_va & (page_bytes(e.size) - 1));
    if (ctx.virt) begin
      sum = gct_csr.vs_sum;
      mxr = gct_csr.vs_mxr || gct_csr.mxr;
    end else begin
      sum = gct_csr.sum;
      mxr = gct_csr.mxr;
    end
    if (ctx.virt && (gct_csr.vsatp_mode == SATP_MODE_BARE)) begin
      vs_ok = 1'b1;
    end else begin
      vs_ok = (ctx.priv == PRIV_U) ? e.perm.u : (!e.perm.u || sum);
      if (ctx.hlvx) begin
        vs_ok = vs_ok && e.perm.x;
      end else if (store) begin
        vs_ok = vs_ok && e.perm.w && e.perm.d;
      end else begin
        vs_ok = vs_ok && (e.perm.r || (mxr && e.perm.x));
      end
    end
    g_ok = 1'b1;
    if (ctx.virt) begin
      if (ctx.hlvx) begin
        g_ok = e.gperm.x;
      end else if (store) begin
        g_ok = e.gperm.w && e.gperm.d;
      end else begin
        g_ok = e.gperm.r || (gct_csr.mxr && e.gperm.x);
      end
    end
    if (!vs_ok) begin
      return FAULT;
    end
    return g_ok ? HIT : REFUSED;
  endfunction

  function automatic bit entry_matches(model_entry_t e, longint unsigned va);
    int asid;
    asid = ctx.virt ? int'(gct_csr.vsatp_asid) : int'(gct_csr.satp_asid);
    return e.live && (e.guest == ctx.virt) && (!e.guest || (e.vmid == int'(gct_csr.hgatp_vmid)))
           && (e.g || (e.asid == asid)) && holds(e, va);
  endfunction

  task automatic random_fill();
    model_entry_t e;
    e.live  = 1'b1;
    e.guest = $urandom % 2;
    e.vmid  = e.guest ? 7 + ($urandom % 2) : 0;
    e.asid  = e.guest ? 2 + ($urandom % 2) : (($urandom % 2) ? 1 : 4);
    e.g     = ($urandom % 6 == 0);
    e.piece = ($urandom % 3 == 0);
    e.size  = page_size_e'($urandom % 3);
    e.va    = random_va() & ~(page_bytes(e.size) - 1);
    e.pa    = next_pa;
    next_pa = next_pa + 64'h4000_0000;
    e.perm  = perm_t'($urandom);
    e.perm.r = e.perm.r || e.perm.w;
    e.gperm = e.guest ? gperm_t'($urandom) : '0;
    model.push_back(e);

    fill_leaf       = '0;
    fill_leaf.vpn   = vpn_t'(e.va >> 12);
    fill_leaf.kind  = e.guest ? KIND_GUEST : KIND_HOST;
    fill_leaf.vmid  = vmid_t'(e.vmid);
    fill_leaf.asid  = asid_t'(e.asid);
    fill_leaf.ppn   = ppn_t'(e.pa >> 12);
    fill_leaf.size  = e.size;
    fill_leaf.perm  = e.perm;
    fill_leaf.gperm = e.gperm;
    fill_leaf.g     = e.g;
    fill_leaf.piece = e.piece;
    fill_result     = RESULT_LEAF;
    fill_gfault     = '0;
    put_fill(NUM_SLOTS'(1) << SLOT_LS0);
  endtask

  task automatic random_fence();
    sfence_kind_e    kind;
    bit              has_addr;
    bit              has_asid;
    bit              has_vmid;
    longint unsigned va;
    int              asid;
    int              vmid;
    kind     = sfence_kind_e'($urandom % 3);
    has_addr = $urandom % 2;
    has_asid = $urandom % 2;
    has_vmid = (kind == SFENCE_GUEST) || ($urandom % 2);
    va       = random_va();
    vmid     = 7 + ($urandom % 2);
    if (kind == SFENCE_HOST) begin
      asid = ($urandom % 2) ? 1 : 4;
    end else begin
      asid = 2 + ($urandom % 2);
    end
    fence(kind, has_addr, va, has_asid, asid, has_vmid, vmid);
    foreach (model[i]) begin
      bit page;
      bit space;
      bit gone;
      page  = !has_addr || holds(model[i], va) || model[i].piece;
      space = !has_asid || ((model[i].asid == asid) && !model[i].g);
      unique case (kind)
        SFENCE_HOST:  gone = !model[i].guest && page && space;
        SFENCE_GUEST: gone = model[i].guest && (model[i].vmid == vmid) && page && space;
        default:      gone = model[i].guest && (!has_vmid || (model[i].vmid == vmid));
      endcase
      if (gone) begin
        model[i].live = 1'b0;
      end
    end
  endtask

  task automatic random_lookup();
    tlb_resp_t       answer;
    miss_req_t       miss;
    bit              store;
    bit              found;
    longint unsigned pa;
    outcome_e        got;
    gct_csr.vsatp_mode = ($urandom % 8 == 0) ? SATP_MODE_BARE : SATP_MODE_SV39;
    gct_csr.hgatp_vmid = VMID_W'(7 + ($urandom % 2));
    gct_csr.vsatp_asid = ASID_W'(2 + ($urandom % 2));
    gct_csr.satp_asid  = ASID_W'(($urandom % 2) ? 1 : 4);
    gct_csr.sum        = $urandom % 2;
    gct_csr.mxr        = $urandom % 2;
    gct_csr.vs_sum     = $urandom % 2;
    gct_csr.vs_mxr     = $urandom % 2;
    if ($urandom % 2) begin
      as_guest(($urandom % 2) ? PRIV_S : PRIV_U, ($urandom % 6 == 0));
    end else begin
      as_host(($urandom % 2) ? PRIV_S : PRIV_U);
    end
    store  = !ctx.hlvx && ($urandom % 3 == 0);
    req_va = random_va();
    lookup(req_va, store, answer, miss);
    checks++;
    if (answer.miss && !miss.gstage_refused) begin
      return;
    end
    if (answer.miss) begin
      got = REFUSED;
      random_refusals++;
    end else if (answer.exc.valid) begin
      got = FAULT;
      random_faults++;
    end else begin
      got = HIT;
      random_hits++;
    end
    found = 1'b0;
    foreach (model[i]) begin
      if (entry_matches(model[i], req_va) && (entry_outcome(model[i], store, pa) == got)
          && ((got != HIT) || (answer.paddr == 48'(pa)))
          && ((got != FAULT) || (answer.exc.cause == (store ? EXC_STORE_PAGE : EXC_LOAD_PAGE)))) begin
        found = 1'b1;
      end
    end
    if (!found) begin
      errors++;
      $error("random %s va %016h virt %0d priv %0d hlvx %0d: %s pa %012h cause %0d, no cached entry gives it",
             store ? "store" : "load", req_va, ctx.virt, ctx.priv, ctx.hlvx, got.name(),
             answer.paddr, answer.exc.cause);
    end
  endtask

  task automatic random_phase(int steps);
    fence(SFENCE_HOST, 1'b0, 0, 1'b0, 0, 1'b0, 0);
    fence(SFENCE_GSTAGE, 1'b0, 0, 1'b0, 0, 1'b0, 0);
    model.delete();
    next_pa         = 64'h0000_0010_0000_0000;
    random_hits     = 0;
    random_refusals = 0;
    random_faults   = 0;
    gct_csr.hgatp_mode = HGATP_MODE_SV39X4;
    for (int k = 0; k < steps; k++) begin
      int pick;
      pick = $urandom % 100;
      if (pick < 25) begin
        random_fill();
      end else if (pick < 32) begin
        random_fence();
      end else begin
        random_lookup();
      end
    end
    $display("tb: random lookups gave %0d hits, %0d refusals, %0d faults", random_hits,
             random_refusals, random_faults);
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  localparam longint unsigned VA_HOST = 64'h0000_0000_4000_1000;
  localparam longint unsigned VA_GUEST = 64'h0000_0000_4000_2000;
  localparam longint unsigned VA_OTHER = 64'h0000_0000_4000_3000;
  localparam longint unsigned VA_SUPER = 64'h0000_0000_8020_0000;
  localparam longint unsigned VA_XONLY = 64'h0000_0000_4010_0000;
  localparam longint unsigned VA_KEEP = 64'h0000_0000_4011_0000;

  perm_t  perm;
  gperm_t gperm;

  initial begin
    errors     = 0;
    checks     = 0;
    rst_n      = 1'b0;
    gct_csr    = '0;
    gct_flush  = '0;
    csr_bus    = '0;
    sfence     = '0;
    req        = '0;
    itlb_req   = '0;
    fetch_pmp  = '0;
    fill_slots = '0;

    gct_csr.priv       = PRIV_S;
    gct_csr.satp_mode  = SATP_MODE_SV39;
    gct_csr.satp_asid  = ASID_W'(HOST_ASID);
    gct_csr.vsatp_mode = SATP_MODE_SV39;
    gct_csr.vsatp_asid = ASID_W'(GUEST_ASID);
    gct_csr.hgatp_mode = HGATP_MODE_SV39X4;
    gct_csr.hgatp_vmid = VMID_W'(VMID);
    as_host(PRIV_S);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // PMP entry 0 opens every address below M
    @(posedge clk);
    csr_bus.we    <= 1'b1;
    csr_bus.addr  <= CSR_PMPADDR0;
    csr_bus.wdata <= 64'h3f_ffff_ffff_ffff;
    @(posedge clk);
    csr_bus.addr  <= CSR_PMPCFG0;
    csr_bus.wdata <= 64'h1f;
    @(posedge clk);
    csr_bus.we <= 1'b0;

    // Kinds and VMIDs
    fill_page(VA_HOST, 64'h8100_0000, PAGE_4K, 1'b0, 0, PERM_ALL, '0, 1'b0);
    fill_page(VA_GUEST, 64'h8200_0000, PAGE_4K, 1'b1, VMID, PERM_ALL, GPERM_ALL, 1'b0);
    expect_access("host hit", VA_HOST, 1'b0, HIT, 64'h8100_0000);
    expect_access("host misses a guest entry", VA_GUEST, 1'b0, MISS);
    as_guest(PRIV_S);
    expect_access("guest hit", VA_GUEST, 1'b0, HIT, 64'h8200_0000);
    expect_access("guest misses a host entry", VA_HOST, 1'b0, MISS);
    gct_csr.hgatp_vmid = VMID_W'(VMID + 1);
    expect_access("other VMID misses", VA_GUEST, 1'b0, MISS);
    gct_csr.hgatp_vmid = VMID_W'(VMID);
    gct_csr.vsatp_asid = ASID_W'(GUEST_ASID + 1);
    expect_access("other guest ASID misses", VA_GUEST, 1'b0, MISS);
    gct_csr.vsatp_asid = ASID_W'(GUEST_ASID);
    gct_csr.satp_asid  = ASID_W'(GUEST_ASID + 5);
    expect_access("host ASID does not matter to a guest", VA_GUEST, 1'b0, HIT, 64'h8200_0000);
    gct_csr.satp_asid = ASID_W'(HOST_ASID);

    // VS-stage bits come first, then G-stage bits
    perm  = PERM_ALL;
    perm.u = 1'b1;
    gperm = GPERM_ALL;
    gperm.r = 1'b0;
    fill_page(VA_OTHER, 64'h8300_0000, PAGE_4K, 1'b1, VMID, perm, gperm, 1'b0);
    expect_access("VS-stage U refuses before the G stage", VA_OTHER, 1'b0, FAULT, 0,
                  EXC_LOAD_PAGE);
    gct_csr.vs_sum = 1'b1;
    expect_access("vsstatus.SUM, then G-stage R refuses", VA_OTHER, 1'b0, REFUSED);
    expect_access("the refused entry is dropped", VA_OTHER, 1'b0, MISS);
    gct_csr.sum = 1'b1;
    gct_csr.vs_sum = 1'b0;
    fill_page(VA_OTHER, 64'h8300_0000, PAGE_4K, 1'b1, VMID, perm, gperm, 1'b0);
    expect_access("mstatus.SUM does not reach the VS stage", VA_OTHER, 1'b0, FAULT, 0,
                  EXC_LOAD_PAGE);
    gct_csr.sum = 1'b0;
    settle();

    // MXR: vsstatus.MXR widens the VS stage only, mstatus.MXR both
    perm  = '{r: 1'b0, w: 1'b0, x: 1'b1, u: 1'b0, d: 1'b1};
    gperm = '{r: 1'b0, w: 1'b0, x: 1'b1, d: 1'b1};
    fill_page(VA_XONLY, 64'h8300_0000, PAGE_4K, 1'b1, VMID, perm, gperm, 1'b0);
    expect_access("execute-only without MXR", VA_XONLY, 1'b0, FAULT, 0, EXC_LOAD_PAGE);
    gct_csr.vs_mxr = 1'b1;
    expect_access("vsstatus.MXR, G stage still refuses", VA_XONLY, 1'b0, REFUSED);
    settle();
    fill_page(VA_XONLY, 64'h8300_0000, PAGE_4K, 1'b1, VMID, perm, gperm, 1'b0);
    gct_csr.vs_mxr = 1'b0;
    gct_csr.mxr    = 1'b1;
    expect_access("mstatus.MXR widens both stages", VA_XONLY, 1'b0, HIT, 64'h8300_0000);
    gct_csr.mxr = 1'b0;

    // HLVX needs X in both stages in place of R
    as_guest(PRIV_U, 1'b1);
    perm = '{r: 1'b1, w: 1'b0, x: 1'b0, u: 1'b1, d: 1'b1};
    fill_page(VA_OTHER + 64'h1000, 64'h8400_0000, PAGE_4K, 1'b1, VMID, perm, GPERM_ALL, 1'b0);
    expect_access("HLVX of a page without X", VA_OTHER + 64'h1000, 1'b0, FAULT, 0,
                  EXC_LOAD_PAGE);
    perm = '{r: 1'b0, w: 1'b0, x: 1'b1, u: 1'b1, d: 1'b1};
    gperm = '{r: 1'b1, w: 1'b1, x: 1'b0, d: 1'b1};
    fill_page(VA_OTHER + 64'h2000, 64'h8500_0000, PAGE_4K, 1'b1, VMID, perm, gperm, 1'b0);
    expect_access("HLVX with G-stage X clear", VA_OTHER + 64'h2000, 1'b0, REFUSED);
    settle();
    fill_page(VA_OTHER + 64'h2000, 64'h8500_0000, PAGE_4K, 1'b1, VMID, perm, GPERM_ALL, 1'b0);
    expect_access("HLVX of an execute-only page", VA_OTHER + 64'h2000, 1'b0, HIT, 64'h8500_0000);

    // A store needs G-stage W and D
    as_guest(PRIV_S);
    gperm = '{r: 1'b1, w: 1'b1, x: 1'b0, d: 1'b0};
    fill_page(VA_OTHER + 64'h3000, 64'h8600_0000, PAGE_4K, 1'b1, VMID, PERM_ALL, gperm, 1'b0);
    expect_access("load with G-stage D clear", VA_OTHER + 64'h3000, 1'b0, HIT, 64'h8600_0000);
    expect_access("store with G-stage D clear", VA_OTHER + 64'h3000, 1'b1, REFUSED);
    settle();

    // Fault records give the walk's guest-page fault with its trap values
    fill_leaf      = '0;
    fill_leaf.vpn  = vpn_t'(64'h0000_0000_5000_0000 >> 12);
    fill_leaf.kind = KIND_GUEST;
    fill_leaf.vmid = vmid_t'(VMID);
    fill_leaf.asid = asid_t'(GUEST_ASID);
    fill_result    = RESULT_GUEST_PAGE_FAULT;
    fill_gfault    = '{pte_read: 1'b1, gpa_shift: 64'h0000_0000_2004_0000};
    put_fill(NUM_SLOTS'(1) << SLOT_LS0);
    expect_htrap("guest-page fault on a load", 64'h0000_0000_5000_0008, 1'b0,
                 EXC_LOAD_GUEST_PAGE, 1'b1, 64'h0000_0000_2004_0000);
    expect_htrap("guest-page fault on a store", 64'h0000_0000_5000_0010, 1'b1,
                 EXC_STORE_GUEST_PAGE, 1'b1, 64'h0000_0000_2004_0000);
    as_host(PRIV_S);
    expect_access("the guest record is not the host's", 64'h0000_0000_5000_0008, 1'b0, MISS);
    as_guest(PRIV_S);
    settle();

    // vsatp Bare: the guest physical address must fit the G stage
    gct_csr.vsatp_mode = SATP_MODE_BARE;
    expect_htrap("past 41 bits under Sv39x4", 64'h0000_0200_0000_1000, 1'b0,
                 EXC_LOAD_GUEST_PAGE, 1'b0, 64'h0000_0200_0000_1000 >> 2);
    expect_access("41 bits under Sv39x4 miss", 64'h0000_01ff_0000_1000, 1'b0, MISS);
    gct_csr.hgatp_mode = HGATP_MODE_SV48X4;
    expect_access("past 41 bits under Sv48x4 miss", 64'h0000_0200_0000_1000, 1'b0, MISS);
    expect_htrap("past 50 bits under Sv48x4", 64'h0004_0000_0000_1000, 1'b1,
                 EXC_STORE_GUEST_PAGE, 1'b0, 64'h0004_0000_0000_1000 >> 2);
    settle();
    fill_page(64'h0003_ff00_0000_0000, 64'h8700_0000, PAGE_4K, 1'b1, VMID, PERM_ALL, GPERM_ALL,
              1'b0);
    expect_access("a 50-bit guest address hits", 64'h0003_ff00_0000_0018, 1'b0, HIT,
                  64'h8700_0018);

    // Without a VS stage one entry serves VS and VU, whatever its U bit
    expect_access("no VS stage, from VS", 64'h0003_ff00_0000_0020, 1'b1, HIT, 64'h8700_0020);
    as_guest(PRIV_U);
    expect_access("no VS stage, from VU", 64'h0003_ff00_0000_0028, 1'b1, HIT, 64'h8700_0028);
    as_guest(PRIV_S);

    // Both stages Bare: the identity with the 48-bit rule
    gct_csr.hgatp_mode = SATP_MODE_BARE;
    expect_access("both Bare", 64'h0000_1234_5678_9000, 1'b0, HIT, 64'h0000_1234_5678_9000);
    expect_access("both Bare past 48 bits", 64'h0001_0000_0000_0000, 1'b0, FAULT, 0,
                  EXC_LOAD_ACCESS);
    gct_csr.hgatp_mode = HGATP_MODE_SV39X4;
    gct_csr.vsatp_mode = SATP_MODE_SV39;
    expect_access("VS stage checks its canonical form", 64'h0000_4000_0000_0000, 1'b0, FAULT, 0,
                  EXC_LOAD_PAGE);
    settle();

    // Superpages and pieces
    fill_page(VA_KEEP, 64'h8b00_0000, PAGE_4K, 1'b1, VMID, PERM_ALL, GPERM_ALL, 1'b0);
    fill_page(VA_SUPER, 64'h9000_0000, PAGE_2M, 1'b1, VMID, PERM_ALL, GPERM_ALL, 1'b1);
    fill_page(64'h0000_0000_c000_0000, 64'hc000_0000, PAGE_1G, 1'b1, VMID, PERM_ALL, GPERM_ALL,
              1'b0);
    fill_page(64'h0000_0000_0060_0000, 64'ha000_0000, PAGE_2M, 1'b0, 0, PERM_ALL, '0, 1'b1);
    fill_page(VA_GUEST + 64'h0001_0000, 64'h8201_0000, PAGE_4K, 1'b1, VMID, PERM_ALL, GPERM_ALL,
              1'b1);
    expect_access("2 MiB guest piece", VA_SUPER + 64'h1_2348, 1'b0, HIT, 64'h9001_2348);
    expect_access("1 GiB guest page", 64'h0000_0000_c123_4000, 1'b0, HIT, 64'hc123_4000);
    expect_access("4 KiB guest piece", VA_GUEST + 64'h0001_0008, 1'b0, HIT, 64'h8201_0008);

    // A guest fence by address clears the guest pieces and the page named
    fence(SFENCE_GUEST, 1'b1, VA_GUEST, 1'b0, 0, 1'b1, VMID);
    expect_access("guest page fenced", VA_GUEST, 1'b0, MISS);
    expect_access("2 MiB guest piece fenced", VA_SUPER, 1'b0, MISS);
    expect_access("4 KiB guest piece in another set fenced", VA_GUEST + 64'h0001_0000, 1'b0, MISS);
    expect_access("1 GiB guest page kept", 64'h0000_0000_c000_0000, 1'b0, HIT, 64'hc000_0000);
    expect_access("guest page of another address kept", VA_KEEP, 1'b0, HIT, 64'h8b00_0000);
    as_host(PRIV_S);
    expect_access("host piece kept by a guest fence", 64'h0000_0000_0060_0000, 1'b0, HIT,
                  64'ha000_0000);
    expect_access("host page kept by a guest fence", VA_HOST, 1'b0, HIT, 64'h8100_0000);

    // A host fence leaves guest entries
    fence(SFENCE_HOST, 1'b0, 0, 1'b0, 0, 1'b0, 0);
    expect_access("host page after a full host fence", VA_HOST, 1'b0, MISS);
    as_guest(PRIV_S);
    expect_access("guest page kept by a host fence", VA_KEEP, 1'b0, HIT, 64'h8b00_0000);

    // A G-stage fence of one VMID keeps the other VMIDs
    fill_page(VA_GUEST, 64'h8800_0000, PAGE_4K, 1'b1, VMID + 1, PERM_ALL, GPERM_ALL, 1'b0);
    fill_page(64'h0000_0000_4020_0000, 64'h8a00_0000, PAGE_2M, 1'b1, VMID + 1, PERM_ALL,
              GPERM_ALL, 1'b0);
    fence(SFENCE_GSTAGE, 1'b1, VA_OTHER, 1'b0, 0, 1'b1, VMID);
    expect_access("4 KiB page of the VMID fenced", VA_KEEP, 1'b0, MISS);
    expect_access("1 GiB page of the VMID fenced", 64'h0000_0000_c000_0000, 1'b0, MISS);
    gct_csr.hgatp_vmid = VMID_W'(VMID + 1);
    expect_access("4 KiB page of another VMID kept", VA_GUEST, 1'b0, HIT, 64'h8800_0000);
    expect_access("2 MiB page of another VMID kept", 64'h0000_0000_4021_0000, 1'b0, HIT,
                  64'h8a01_0000);

    // A G-stage fence of every VMID, as a write of vsatp or hgatp to or from Bare sends
    as_host(PRIV_S);
    fill_page(VA_HOST, 64'h8100_0000, PAGE_4K, 1'b0, 0, PERM_ALL, '0, 1'b0);
    fence(SFENCE_GSTAGE, 1'b0, 0, 1'b0, 0, 1'b0, 0);
    expect_access("host page kept by a G-stage fence", VA_HOST, 1'b0, HIT, 64'h8100_0000);
    as_guest(PRIV_S);
    expect_access("4 KiB page of every VMID fenced", VA_GUEST, 1'b0, MISS);
    expect_access("2 MiB page of every VMID fenced", 64'h0000_0000_4021_0000, 1'b0, MISS);
    gct_csr.hgatp_vmid = VMID_W'(VMID);
    settle();

    // A guest fence by ASID keeps global entries and other ASIDs
    fill_page(VA_GUEST, 64'h8200_0000, PAGE_4K, 1'b1, VMID, PERM_ALL, GPERM_ALL, 1'b0);
    fill_leaf.vpn  = vpn_t'(VA_OTHER >> 12);
    fill_leaf.ppn  = ppn_t'(64'h8300_0000 >> 12);
    fill_leaf.g    = 1'b1;
    put_fill(NUM_SLOTS'(1) << SLOT_LS0);
    fence(SFENCE_GUEST, 1'b0, 0, 1'b1, GUEST_ASID, 1'b1, VMID);
    expect_access("guest page of the ASID fenced", VA_GUEST, 1'b0, MISS);
    expect_access("global guest page kept", VA_OTHER, 1'b0, HIT, 64'h8300_0000);
    settle();

    // ITLB fill of a guest walk
    fill_leaf       = '0;
    fill_leaf.vpn   = vpn_t'(64'h0000_0001_0000_0000 >> 12);
    fill_leaf.kind  = KIND_GUEST;
    fill_leaf.vmid  = vmid_t'(VMID);
    fill_leaf.asid  = asid_t'(GUEST_ASID);
    fill_result     = RESULT_GUEST_PAGE_FAULT;
    fill_gfault     = '{pte_read: 1'b0, gpa_shift: 64'h0000_0000_0400_0000};
    @(posedge clk);
    fill_slots = NUM_SLOTS'(1) << SLOT_FETCH;
    force dut.fill_valid  = 1'b1;
    force dut.fill_result = fill_result;
    force dut.fill_leaf   = fill_leaf;
    force dut.fill_gfault = fill_gfault;
    force dut.fill_slots  = fill_slots;
    @(negedge clk);
    checks++;
    if (!itlb_fill.valid || !itlb_fill.exc.valid || (itlb_fill.exc.cause != EXC_INSTR_GUEST_PAGE)
        || !itlb_fill.virt || (itlb_fill.vmid != VMID_W'(VMID)) || !itlb_fill.htrap.gva
        || (itlb_fill.htrap.gpa_shift != 64'h0000_0000_0400_0000)) begin
      errors++;
      $error("ITLB fill of a guest-page fault: %p", itlb_fill);
    end
    @(posedge clk);
    release dut.fill_valid;
    release dut.fill_result;
    release dut.fill_leaf;
    release dut.fill_gfault;
    release dut.fill_slots;

    random_phase(3000);

    $display("tb: %0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

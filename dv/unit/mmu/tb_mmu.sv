// Testbench of the memory management unit: PMP, TLBs, page walks and fences.
module tb_mmu;

  import enc_pkg::*;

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

  // Watchdog
  initial begin
    #20000000;
    $display("tb: watchdog");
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
  // REFERENCE PMP
  // ==========================================================================
  // Written from the privileged specification: entries are checked in
  // order, the first whose range holds the address decides, M mode passes
  // unlocked entries and any address that no entry matches.
  class pmp_ref;
    byte unsigned    cfg[16];
    longint unsigned addr[16];

    function new();
      foreach (cfg[i]) begin
        cfg[i]  = 0;
        addr[i] = 0;
      end
    endfunction

    function bit locked(int i);
      return cfg[i][7];
    endfunction

    function void write(int csr, longint unsigned value);
      if ((csr == 'h3a0) || (csr == 'h3a2)) begin
        int first;
        first = (csr == 'h3a0) ? 0 : 8;
        for (int k = 0; k < 8; k++) begin
          byte unsigned b;
          b = byte'(value >> (8 * k));
          if (!locked(first + k)) begin
            b = b & 8'h9f;
            if (!b[0]) begin
              b[1] = 1'b0;
            end
            cfg[first + k] = b;
          end
        end
      end else if ((csr >= 'h3b0) && (csr < 'h3c0)) begin
        int i;
        bit tor_above;
        i = csr - 'h3b0;
        tor_above = (i < 15) && locked(i + 1) && (cfg[i + 1][4:3] == 2'd1);
        if (!locked(i) && !tor_above) begin
          addr[i] = value & ((64'd1 << 54) - 1);
        end
      end
    endfunction

    function longint unsigned read(int csr);
      longint unsigned value;
      value = 0;
      if ((csr == 'h3a0) || (csr == 'h3a2)) begin
        int first;
        first = (csr == 'h3a0) ? 0 : 8;
        for (int k = 0; k < 8; k++) begin
          value |= longint'(cfg[first + k]) << (8 * k);
        end
      end else if ((csr >= 'h3b0) && (csr < 'h3c0)) begin
        value = addr[csr - 'h3b0];
      end
      return value;
    endfunction

    function bit in_range(int i, longint unsigned pa);
      longint unsigned lo;
      longint unsigned hi;
      case (cfg[i][4:3])
        2'd1: begin
          lo = (i == 0) ? 0 : (addr[i-1] << 2);
          hi = addr[i] << 2;
          return (pa >= lo) && (pa < hi);
        end
        2'd2: begin
          lo = addr[i] << 2;
          return (pa >= lo) && (pa < lo + 4);
        end
        2'd3: begin
          int ones;
          longint unsigned size;
          ones = 0;
          while ((ones < 54) && addr[i][ones]) begin
            ones++;
          end
          if (ones >= 53) begin
            return 1'b1;
          end
          size = 64'd8 << ones;
          lo   = (addr[i] << 2) & ~(size - 1);
          return (pa >= lo) && (pa < lo + size);
        end
        default: return 1'b0;
      endcase
    endfunction

    // One 4-byte granule
    function bit granule(longint unsigned pa, int priv, int access);
      for (int i = 0; i < 16; i++) begin
        if (in_range(i, pa)) begin
          if ((priv == 3) && !locked(i)) begin
            return 1'b1;
          end
          return cfg[i][access];
        end
      end
      return priv == 3;
    endfunction

    // Every granule of an aligned access of 1 << size bytes
    function bit allow(longint unsigned pa, int priv, int access, int size);
      if (!granule(pa, priv, access)) begin
        return 1'b0;
      end
      return (size < 3) || granule(pa | 4, priv, access);
    endfunction
  endclass

  pmp_ref ref_pmp;

  // ==========================================================================
  // MEMORY AND REFERENCE WALK
  // ==========================================================================
  // Page tables as doublewords; addresses in err_addr answer with a bus error
  longint unsigned mem[longint unsigned];
  bit              err_addr[longint unsigned];
  longint unsigned next_table;

  localparam longint unsigned PTE_V = 64'h01;
  localparam longint unsigned PTE_R = 64'h02;
  localparam longint unsigned PTE_W = 64'h04;
  localparam longint unsigned PTE_X = 64'h08;
  localparam longint unsigned PTE_U = 64'h10;
  localparam longint unsigned PTE_G = 64'h20;
  localparam longint unsigned PTE_A = 64'h40;
  localparam longint unsigned PTE_D = 64'h80;
  localparam longint unsigned PTE_RWXAD = 64'hce;

  localparam longint unsigned TABLE_BASE = 64'h8010_0000;

  function automatic longint unsigned new_table();
    longint unsigned t;
    t          = next_table;
    next_table = next_table + 4096;
    return t;
  endfunction

  function automatic int unsigned vpn_part(longint unsigned va, int level);
    return int'((va >> (12 + 9 * level)) & 64'h1ff);
  endfunction

  // Writes a leaf at level for va, making the tables above it
  function automatic void map(longint unsigned root, bit sv48, longint unsigned va,
                              longint unsigned pa, int level, longint unsigned flags);
    longint unsigned table_pa;
    table_pa = root;
    for (int l = sv48 ? 3 : 2; l > level; l--) begin
      longint unsigned pte_addr;
      longint unsigned pte;
      pte_addr = table_pa + 8 * vpn_part(va, l);
      pte      = mem.exists(pte_addr) ? mem[pte_addr] : 0;
      if (!pte[0] || (pte & 64'he) != 0) begin
        longint unsigned t;
        t = new_table();
        pte = ((t >> 12) << 10) | PTE_V;
        mem[pte_addr] = pte;
      end
      table_pa = ((pte >> 10) & ((64'd1 << 44) - 1)) << 12;
    end
    mem[table_pa + 8 * vpn_part(va, level)] = ((pa >> 12) << 10) | flags;
  endfunction

  function automatic longint unsigned pte_addr_of(longint unsigned root, bit sv48,
                                                  longint unsigned va, int level);
    longint unsigned table_pa;
    table_pa = root;
    for (int l = sv48 ? 3 : 2; l > level; l--) begin
      longint unsigned pte;
      pte      = mem[table_pa + 8 * vpn_part(va, l)];
      table_pa = ((pte >> 10) & ((64'd1 << 44) - 1)) << 12;
    end
    return table_pa + 8 * vpn_part(va, level);
  endfunction

  typedef struct {
    int              fault;    // 0 none, 1 page, 2 access
    longint unsigned pa;
    int              level;
    longint unsigned pte;
    bit              g;
    bit              wide;     // leaf page above 48 bits, pa holds its full address
  } xlate_t;

  // The walk as the specification states it
  function automatic xlate_t ref_walk(longint unsigned root, bit sv48, longint unsigned va);
    xlate_t          x;
    longint unsigned table_pa;
    x.fault  = 0;
    x.g      = 0;
    x.wide   = 0;
    table_pa = root;
    for (int level = sv48 ? 3 : 2; level >= 0; level--) begin
      longint unsigned a;
      longint unsigned pte;
      longint unsigned ppn;
      a = table_pa + 8 * vpn_part(va, level);
      if ((a >> 48) != 0 || !ref_pmp.allow(a, 1, 0, 3) || err_addr.exists(a)) begin
        x.fault = 2;
        return x;
      end
      pte   = mem.exists(a) ? mem[a] : 0;
      ppn   = (pte >> 10) & ((64'd1 << 44) - 1);
      x.g   = x.g || pte[5];
      x.pte = pte;
      if (!pte[0] || (!pte[1] && pte[2]) || (pte >> 54) != 0) begin
        x.fault = 1;
        return x;
      end
      if (pte[1] || pte[3]) begin
        longint unsigned low_mask;
        low_mask = (64'd1 << (9 * level)) - 1;
        if ((ppn & low_mask) != 0 || !pte[6]) begin
          x.fault = 1;
        end else begin
          x.wide  = (ppn >> 36) != 0;
          x.level = level;
          x.pa    = ((ppn & ~low_mask) << 12) | (va & ((64'd1 << (12 + 9 * level)) - 1));
        end
        return x;
      end
      if (level == 0 || pte[7] || pte[6] || pte[4]) begin
        x.fault = 1;
        return x;
      end
      table_pa = ppn << 12;
    end
    return x;
  endfunction

  // Outcome of a load or store: 0 none, else the cause
  function automatic int ref_access(longint unsigned root, bit sv48, longint unsigned va,
                                    bit store, int size, output longint unsigned pa);
    xlate_t x;
    bit     canonical;
    bit     mode_ok;
    bit     kind_ok;
    int     priv;
    priv = int'(gct_csr.ls_priv);
    pa   = va & ((64'd1 << 48) - 1);
    if ((gct_csr.satp_mode == SATP_MODE_BARE) || (priv == 3)) begin
      if ((va >> 48) != 0) begin
        return store ? 7 : 5;
      end
    end else begin
      if (sv48) begin
        canonical = ((va >> 47) == 0) || ((va >> 47) == 64'h1_ffff);
      end else begin
        canonical = ((va >> 38) == 0) || ((va >> 38) == 64'h3ff_ffff);
      end
      if (!canonical) begin
        return store ? 15 : 13;
      end
      x = ref_walk(root, sv48, va);
      if (x.fault == 1) begin
        return store ? 15 : 13;
      end
      if (x.fault == 2) begin
        return store ? 7 : 5;
      end
      mode_ok = (priv == 0) ? x.pte[4] : (!x.pte[4] || gct_csr.sum);
      kind_ok = store ? (x.pte[2] && x.pte[7]) : (x.pte[1] || (gct_csr.mxr && x.pte[3]));
      if (!mode_ok || !kind_ok) begin
        return store ? 15 : 13;
      end
      if (x.wide) begin
        return store ? 7 : 5;
      end
      pa = x.pa;
    end
    if (!ref_pmp.allow(pa, priv, store ? 1 : 0, size)) begin
      return store ? 7 : 5;
    end
    return 0;
  endfunction

  // ==========================================================================
  // PTE READ RESPONDER
  // ==========================================================================
  // Each read is answered after its own latency, so the two walkers'
  // answers can pass each other.
  int              walk_latency_min;
  int              walk_latency_max;
  int              walk_ready_pct;
  int              walk_reads;
  int              walk_in_flight;
  int              walk_in_flight_max;
  bit              pending_valid[2];
  int              pending_due[2];
  longint unsigned pending_addr[2];

  always @(posedge clk) begin
    bit sent;
    sent = 1'b0;
    walk_resp <= '0;
    if (rst_n) begin
      for (int id = 0; id < 2; id++) begin
        if (pending_valid[id] && (cycle >= pending_due[id]) && !sent) begin
          sent                   = 1'b1;
          walk_resp.valid       <= 1'b1;
          walk_resp.id          <= 1'(id);
          walk_resp.err         <= err_addr.exists(pending_addr[id]);
          walk_resp.data        <= mem.exists(pending_addr[id]) ? mem[pending_addr[id]] : 64'h0;
          pending_valid[id]     <= 1'b0;
          walk_in_flight--;
        end
      end
      if (walk_req.valid && walk_ready) begin
        if (pending_valid[walk_req.id]) begin
          errors++;
          $error("walker %0d sent a second read", walk_req.id);
        end
        pending_valid[walk_req.id] <= 1'b1;
        pending_addr[walk_req.id]  <= walk_req.paddr;
        pending_due[walk_req.id]   <= cycle + walk_latency_min
                                      + ($urandom % (walk_latency_max - walk_latency_min + 1));
        walk_reads++;
        walk_in_flight++;
        if (walk_in_flight > walk_in_flight_max) begin
          walk_in_flight_max = walk_in_flight;
        end
      end
    end
    walk_ready <= ($urandom % 100) < walk_ready_pct;
  end

  // Read latency R as the MMU sees it: the cycle the read is taken to the
  // cycle its response is valid
  int read_taken[2];
  int read_latency;

  always @(posedge clk) begin
    if (walk_req.valid && walk_ready) begin
      read_taken[walk_req.id] = cycle;
    end
    if (walk_resp.valid) begin
      read_latency = cycle - read_taken[walk_resp.id];
    end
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
    ref_pmp.write(csr, value);
  endtask

  task automatic csr_check(int csr);
    @(posedge clk);
    csr_bus.addr <= 12'(csr);
    @(negedge clk);
    if (csr_rdata != ref_pmp.read(csr)) begin
      errors++;
      $error("csr %03h reads %016h, expected %016h", csr, csr_rdata, ref_pmp.read(csr));
    end
    checks++;
  endtask

  task automatic set_mode(priv_e priv, logic [3:0] satp_mode);
    @(posedge clk);
    gct_csr.priv      <= priv;
    gct_csr.ls_priv   <= priv;
    gct_csr.satp_mode <= satp_mode;
    @(posedge clk);
  endtask

  task automatic set_satp(logic [3:0] mode, longint unsigned root, int asid);
    @(posedge clk);
    gct_csr.satp_mode <= mode;
    gct_csr.satp_ppn  <= SATP_PPN_W'(root >> 12);
    gct_csr.satp_asid <= ASID_W'(asid);
    @(posedge clk);
  endtask

  // One request on a pipe, its answer sampled in A2
  task automatic lookup(int pipe, longint unsigned vaddr, bit store, int size,
                        output tlb_resp_t answer);
    @(posedge clk);
    req[pipe].valid <= 1'b1;
    req[pipe].vaddr <= vaddr;
    req[pipe].store <= store;
    req[pipe].size  <= mem_size_e'(size);
    req[pipe].ctx   <= '{virt: 1'b0, priv: gct_csr.ls_priv, hlvx: 1'b0};
    @(posedge clk);
    req[pipe] <= '0;
    @(posedge clk);
    @(negedge clk);
    answer = resp[pipe];
  endtask

  // Bare-mode access checked in A2
  task automatic access(int pipe, longint unsigned vaddr, bit store, bit want_fault);
    tlb_resp_t answer;
    lookup(pipe, vaddr, store, 3, answer);
    checks++;
    if (!answer.valid || (answer.exc.valid != want_fault) || answer.miss
        || (answer.paddr != vaddr[PADDR_W-1:0])
        || (answer.io != (vaddr[PADDR_W-1:0] < 48'h8000_0000))
        || (want_fault && (answer.exc.cause != (store ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS)))) begin
      errors++;
      $error("pipe %0d %s %016h: fault %0d, expected %0d", pipe, store ? "store" : "load", vaddr,
             answer.exc.valid, want_fault);
    end
  endtask

  function automatic bit ls_fault(longint unsigned vaddr, bit store);
    if (vaddr[63:48] != 0) begin
      return 1'b1;
    end
    return !ref_pmp.allow(vaddr, int'(gct_csr.ls_priv), store ? 1 : 0, 3);
  endfunction

  // Waits for the fill that lets a rejected access recycle
  task automatic wait_fill();
    int waited;
    waited = 0;
    while (!fill && (waited < 5000)) begin
      @(negedge clk);
      waited++;
    end
    if (!fill) begin
      errors++;
      $error("no mmu_lsu_fill after a miss");
    end
  endtask

  // A translated access, recycled on every fill like the LQ does, checked
  // against the reference walk. Returns the number of misses.
  longint unsigned cur_root;
  bit              cur_sv48;

  int miss_to_fill;

  task automatic xaccess(int pipe, longint unsigned va, bit store, int size, output int misses);
    tlb_resp_t       answer;
    int              want;
    longint unsigned want_pa;
    int              missed_at;
    misses = 0;
    lookup(pipe, va, store, size, answer);
    missed_at = cycle;
    while (answer.miss && (misses < 8)) begin
      misses++;
      wait_fill();
      if (misses == 1) begin
        miss_to_fill = cycle - missed_at;
      end
      lookup(pipe, va, store, size, answer);
    end
    want = ref_access(cur_root, cur_sv48, va, store, size, want_pa);
    checks++;
    if (answer.miss || (answer.exc.valid != (want != 0))
        || (answer.exc.valid && (int'(answer.exc.cause) != want))
        || (!answer.exc.valid && (answer.paddr != want_pa[PADDR_W-1:0]))) begin
      errors++;
      $error("pipe %0d %s va %016h: miss %0d exc %0d cause %0d pa %012h, expected cause %0d pa %012h",
             pipe, store ? "store" : "load", va, answer.miss, answer.exc.valid, answer.exc.cause,
             answer.paddr, want, want_pa);
    end
  endtask

  // Expects a hit with no walk, or a miss
  task automatic expect_miss(int pipe, longint unsigned va, bit want_miss, string what);
    tlb_resp_t answer;
    lookup(pipe, va, 1'b0, 3, answer);
    checks++;
    if (answer.miss != want_miss) begin
      errors++;
      $error("%s: va %016h miss %0d, expected %0d", what, va, answer.miss, want_miss);
    end
    if (answer.miss) begin
      wait_fill();
    end
  endtask

  task automatic fence(bit has_addr, longint unsigned va, bit has_asid, int asid,
                       output int took);
    int start;
    @(posedge clk);
    sfence.valid    <= 1'b1;
    sfence.has_addr <= has_addr;
    sfence.vaddr    <= va;
    sfence.has_asid <= has_asid;
    sfence.asid     <= ASID_W'(asid);
    start = cycle;
    @(posedge clk);
    sfence <= '0;
    @(negedge clk);
    while (!sfence_done && (cycle - start < 5000)) begin
      @(negedge clk);
    end
    took = cycle - start;
    checks++;
    if (!sfence_done) begin
      errors++;
      $error("SFENCE.VMA never done");
    end
  endtask

  // ITLB miss held until its fill, checked against the reference walk
  task automatic itlb_miss(longint unsigned va, output itlb_fill_t got);
    int waited;
    @(posedge clk);
    itlb_req.valid <= 1'b1;
    itlb_req.vaddr <= va;
    waited = 0;
    @(negedge clk);
    while (!itlb_fill.valid && (waited < 5000)) begin
      @(negedge clk);
      waited++;
    end
    got = itlb_fill;
    if (!got.valid) begin
      errors++;
      $error("no ITLB fill for %016h", va);
    end
    @(posedge clk);
    itlb_req <= '0;
  endtask

  task automatic check_itlb(longint unsigned va);
    itlb_fill_t got;
    xlate_t     x;
    int         want_cause;
    itlb_miss(va, got);
    x = ref_walk(cur_root, cur_sv48, va);
    want_cause = (x.fault == 1) ? 12 : (x.fault == 2) ? 1 : 0;
    // The fill judges a leaf above 48 bits for the fetch, the IFU any other
    if ((x.fault == 0) && x.wide) begin
      want_cause = (x.pte[3] && (x.pte[4] == (gct_csr.priv == PRIV_U))) ? 1 : 12;
    end
    checks++;
    if (!got.valid || (got.vaddr != va) || (got.exc.valid != (want_cause != 0))
        || (got.exc.valid && (int'(got.exc.cause) != want_cause))
        || (!got.exc.valid && ((longint'(got.ppn) != (x.pa >> 12)) || (int'(got.size) != x.level)
                               || (got.x != x.pte[3]) || (got.u != x.pte[4])
                               || (got.g != x.g) || (got.asid != gct_csr.satp_asid)))) begin
      errors++;
      $error("ITLB fill for %016h: exc %0d cause %0d ppn %09h size %0d, expected cause %0d pa %012h level %0d",
             va, got.exc.valid, got.exc.cause, got.ppn, got.size, want_cause, x.pa, x.level);
    end
  endtask

  // A 16-byte chunk, answered per granule
  task automatic fetch(longint unsigned paddr);
    logic [FETCH_GRANULES-1:0] want;
    paddr = paddr & ~64'hf;
    @(posedge clk);
    fetch_pmp.valid <= 1'b1;
    fetch_pmp.paddr <= paddr[PADDR_W-1:0];
    @(negedge clk);
    for (int g = 0; g < FETCH_GRANULES; g++) begin
      want[g] = !ref_pmp.granule(paddr + 4 * g, int'(gct_csr.priv), 2) || (paddr < 64'h8000_0000);
    end
    checks++;
    if (fetch_fault != want) begin
      errors++;
      $error("fetch %012h: fault %b, expected %b", paddr, fetch_fault, want);
    end
    @(posedge clk);
    fetch_pmp <= '0;
  endtask

  // ==========================================================================
  // PMP TESTS
  // ==========================================================================
  task automatic pmp_tests();
    // Reset: every entry off, M passes, S fails
    access(0, 64'h8000_1000, 1'b0, 1'b0);
    access(1, 64'h0000_1000, 1'b1, 1'b0);
    set_mode(PRIV_S, SATP_MODE_BARE);
    access(0, 64'h8000_1000, 1'b0, 1'b1);
    fetch(64'h8000_0000);

    // TOR over the low 2 GiB plus 8 KiB, read only
    set_mode(PRIV_M, SATP_MODE_BARE);
    csr_write('h3b0, (64'h8000_2000) >> 2);
    csr_write('h3a0, 64'h09);
    set_mode(PRIV_S, SATP_MODE_BARE);
    access(0, 64'h8000_1ff8, 1'b0, 1'b0);
    access(1, 64'h8000_1ff8, 1'b1, 1'b1);
    access(0, 64'h8000_2000, 1'b0, 1'b1);

    // NA4 and NAPOT ahead of it
    set_mode(PRIV_M, SATP_MODE_BARE);
    csr_write('h3b1, (64'h8000_1000) >> 2);
    csr_write('h3b2, ((64'h8000_4000) >> 2) | 64'h1ff);   // NAPOT 4 KiB
    csr_write('h3a0, 64'h1f_17_09);
    set_mode(PRIV_U, SATP_MODE_BARE);
    access(0, 64'h8000_1000, 1'b1, 1'b1);                  // TOR entry 0 matches first
    access(0, 64'h8000_4ff8, 1'b1, 1'b0);
    access(1, 64'h8000_5000, 1'b0, 1'b1);
    fetch(64'h8000_4100);
    fetch(64'h0000_4100);

    // The second word of a doubleword in another region
    set_mode(PRIV_M, SATP_MODE_BARE);
    csr_write('h3b4, (64'h8000_6004) >> 2);                // TOR up to the middle word
    csr_write('h3b5, (64'h8000_7000) >> 2);
    csr_write('h3a0, 64'h0b_0000_0000 | 64'h1f_17_09);
    set_mode(PRIV_S, SATP_MODE_BARE);
    access(0, 64'h8000_6000, 1'b0, ls_fault(64'h8000_6000, 1'b0));
    access(1, 64'h8000_5ff8, 1'b1, ls_fault(64'h8000_5ff8, 1'b1));

    // Lock: entry 3 TOR locked, no execute, binds M too
    set_mode(PRIV_M, SATP_MODE_BARE);
    csr_write('h3b3, (64'h9000_0000) >> 2);
    csr_write('h3a0, 64'h89_1f_17_09);
    access(0, 64'h8800_0000, 1'b1, 1'b1);
    access(0, 64'h8800_0000, 1'b0, 1'b0);
    fetch(64'h8800_0000);
    csr_write('h3b3, 64'h0);                             // ignored, locked
    csr_write('h3b2, 64'h0);                             // allowed, entry 3 is TOR but 2 is not locked
    csr_write('h3a0, 64'h00_00_00_00);                   // entry 3 keeps its lock
    for (int c = 0; c < 2; c++) begin
      csr_check('h3a0 + 2 * c);
    end
    for (int a = 0; a < 16; a++) begin
      csr_check('h3b0 + a);
    end

    // R=0 with W=1 keeps W clear
    csr_write('h3a2, 64'h0e);
    csr_check('h3a2);

    // Bare range, and M mode ignores satp
    access(1, 64'h0001_0000_8000_0000, 1'b0, 1'b1);
    set_mode(PRIV_M, SATP_MODE_SV39);
    access(0, 64'h8000_0000, 1'b0, 1'b0);

    // Random entries and accesses against the reference
    for (int round = 0; round < 40; round++) begin
      rst_n <= 1'b0;
      ref_pmp = new();
      @(posedge clk);
      rst_n <= 1'b1;
      set_mode(PRIV_M, SATP_MODE_BARE);
      for (int e = 0; e < 16; e++) begin
        longint unsigned base;
        base = 64'h8000_0000 + ($urandom % 64) * 64'h100;
        csr_write('h3b0 + e, (base >> 2) | ($urandom % 2 ? 64'(($urandom % 32)) : 64'h0));
      end
      csr_write('h3a0, {$urandom, $urandom} & 64'h9f9f_9f9f_9f9f_9f9f & ~64'h8080_8080_0000_0000);
      csr_write('h3a2, {$urandom, $urandom} & 64'h1f1f_1f1f_1f1f_1f1f);
      for (int k = 0; k < 20; k++) begin
        longint unsigned va;
        priv_e           priv;
        bit              store;
        va    = 64'h8000_0000 + ($urandom % 64'h5000);
        va    = va & ~64'h7;
        priv  = ($urandom % 3 == 0) ? PRIV_M : (($urandom % 2) ? PRIV_S : PRIV_U);
        store = $urandom % 2;
        set_mode(priv, SATP_MODE_BARE);
        access(k % 2, va, store, ls_fault(va, store));
        fetch(va);
      end
    end
  endtask

  // ==========================================================================
  // TRANSLATION TESTS
  // ==========================================================================
  task automatic reset_all();
    rst_n <= 1'b0;
    ref_pmp = new();
    mem.delete();
    err_addr.delete();
    next_table = TABLE_BASE;
    @(posedge clk);
    rst_n <= 1'b1;
    set_mode(PRIV_M, SATP_MODE_BARE);
    // Entry 1 opens everything; entry 0 is left for the walk cases
    csr_write('h3b1, 64'h3f_ffff_ffff_ffff);
    csr_write('h3a0, 64'h1f00);
  endtask

  task automatic translation_tests();
    int              misses;
    int              took;
    longint unsigned root39;
    longint unsigned root48;
    int              l2_latency;
    int              walk_latency;

    reset_all();
    walk_latency_min = 4;
    walk_latency_max = 4;
    walk_ready_pct   = 100;

    root39 = new_table();
    root48 = new_table();
    cur_root = root39;
    cur_sv48 = 1'b0;

    // Sv39 pages of every size and permission case
    map(root39, 0, 64'h0000_0000_1000_0000, 64'h8100_0000, 0, PTE_V | PTE_RWXAD);
    map(root39, 0, 64'h0000_0000_1000_1000, 64'h8100_1000, 0, PTE_V | PTE_R | PTE_A);
    map(root39, 0, 64'h0000_0000_1000_2000, 64'h8100_2000, 0, PTE_V | PTE_R | PTE_W | PTE_A);
    map(root39, 0, 64'h0000_0000_1000_3000, 64'h8100_3000, 0, PTE_V | PTE_R | PTE_W);
    map(root39, 0, 64'h0000_0000_1000_4000, 64'h8100_4000, 0, PTE_V | PTE_X | PTE_A);
    map(root39, 0, 64'h0000_0000_1000_5000, 64'h8100_5000, 0, PTE_V | PTE_RWXAD | PTE_U);
    map(root39, 0, 64'h0000_0000_1000_6000, 64'h8100_6000, 0, PTE_V | PTE_W | PTE_A | PTE_D);
    map(root39, 0, 64'h0000_0000_1000_7000, 64'h8100_7000, 0,
        PTE_V | PTE_RWXAD | (64'h1 << 60));
    map(root39, 0, 64'h0000_0000_4020_0000, 64'h8220_0000, 1, PTE_V | PTE_RWXAD);
    map(root39, 0, 64'h0000_0000_4040_0000, 64'h8231_0000, 1, PTE_V | PTE_RWXAD);
    map(root39, 0, 64'h0000_0000_c000_0000, 64'h1_0000_0000, 2, PTE_V | PTE_RWXAD);
    map(root39, 0, 64'h0000_0000_1000_8000, 64'h8100_8000, 0, PTE_V | PTE_RWXAD | PTE_G);
    map(root39, 0, 64'hffff_ffc0_0000_0000, 64'h8300_0000, 0, PTE_V | PTE_RWXAD);

    set_satp(SATP_MODE_SV39, root39, 1);
    set_mode(PRIV_S, SATP_MODE_SV39);

    // First touch walks, the second hits the DTLB
    xaccess(0, 64'h0000_0000_1000_0010, 1'b0, 3, misses);
    walk_latency = miss_to_fill;
    xaccess(0, 64'h0000_0000_1000_0018, 1'b1, 3, misses);
    checks++;
    if (misses != 0) begin
      errors++;
      $error("second access to a filled page missed");
    end
    xaccess(1, 64'h0000_0000_1000_0020, 1'b0, 2, misses);
    checks++;
    if (misses != 0) begin
      errors++;
      $error("the other pipe's DTLB copy missed");
    end

    // Leaf checks
    xaccess(0, 64'h0000_0000_1000_1008, 1'b0, 3, misses);   // read only: load passes
    xaccess(1, 64'h0000_0000_1000_1008, 1'b1, 3, misses);   // store faults
    xaccess(0, 64'h0000_0000_1000_2008, 1'b1, 3, misses);   // D clear on store
    xaccess(0, 64'h0000_0000_1000_2010, 1'b0, 3, misses);   // load passes
    xaccess(0, 64'h0000_0000_1000_3000, 1'b0, 3, misses);   // A clear
    xaccess(1, 64'h0000_0000_1000_3000, 1'b0, 3, misses);   // the fault record
    xaccess(0, 64'h0000_0000_1000_4000, 1'b0, 3, misses);   // execute only
    gct_csr.mxr = 1'b1;
    xaccess(0, 64'h0000_0000_1000_4000, 1'b0, 3, misses);
    gct_csr.mxr = 1'b0;
    xaccess(0, 64'h0000_0000_1000_5000, 1'b0, 3, misses);   // U page from S
    gct_csr.sum = 1'b1;
    xaccess(0, 64'h0000_0000_1000_5000, 1'b0, 3, misses);
    gct_csr.sum = 1'b0;
    set_mode(PRIV_U, SATP_MODE_SV39);
    xaccess(0, 64'h0000_0000_1000_5000, 1'b1, 3, misses);
    xaccess(0, 64'h0000_0000_1000_0000, 1'b0, 3, misses);   // S page from U
    set_mode(PRIV_S, SATP_MODE_SV39);
    xaccess(1, 64'h0000_0000_1000_6000, 1'b0, 3, misses);   // R clear with W set
    xaccess(1, 64'h0000_0000_1000_7000, 1'b0, 3, misses);   // reserved bit
    xaccess(0, 64'h0000_0000_1000_9000, 1'b0, 3, misses);   // invalid PTE
    xaccess(0, 64'h0000_0040_0000_0000, 1'b0, 3, misses);   // not canonical
    xaccess(0, 64'hffff_ffc0_0000_0100, 1'b0, 3, misses);   // canonical top half

    // Superpages and a misaligned one
    xaccess(0, 64'h0000_0000_4021_2340, 1'b0, 3, misses);
    xaccess(1, 64'h0000_0000_4030_0000, 1'b1, 3, misses);
    checks++;
    if (misses != 0) begin
      errors++;
      $error("2 MiB page not found in the superpage DTLB");
    end
    xaccess(0, 64'h0000_0000_4040_0000, 1'b0, 3, misses);
    // PMP on the translated address
    csr_write('h3b0, (64'h1_0000_0000 >> 2) | 64'h7ff_ffff);  // NAPOT 1 GiB, no access
    csr_write('h3a0, 64'h1f18);
    xaccess(0, 64'h0000_0000_c123_4560, 1'b0, 3, misses);
    csr_write('h3a0, 64'h1f00);
    xaccess(1, 64'h0000_0000_c123_4568, 1'b1, 3, misses);

    // L2 TLB hit latency: push the page out of the 2-way DTLB set first
    map(root39, 0, 64'h0000_0000_1002_0000, 64'h8102_0000, 0, PTE_V | PTE_RWXAD);
    map(root39, 0, 64'h0000_0000_1004_0000, 64'h8104_0000, 0, PTE_V | PTE_RWXAD);
    xaccess(0, 64'h0000_0000_1002_0000, 1'b0, 3, misses);
    xaccess(0, 64'h0000_0000_1004_0000, 1'b0, 3, misses);
    xaccess(0, 64'h0000_0000_1000_0000, 1'b0, 3, misses);
    l2_latency = miss_to_fill;
    $display("tb: A2 of the miss to mmu_lsu_fill: %0d cycles for an Sv39 walk with R = %0d, %0d for an L2 TLB hit",
             walk_latency, read_latency, l2_latency);
    checks++;
    if ((l2_latency != 3) || (walk_latency != 2 + 3 * (read_latency + 2) + 2)) begin
      errors++;
      $error("miss latencies %0d and %0d differ from the specification", l2_latency, walk_latency);
    end

    // Walk read faults: PMP on the tables, then a bus error
    csr_write('h3b0, ((TABLE_BASE >> 2) | 64'h1ffff));       // NAPOT 1 MiB, no access
    csr_write('h3a0, 64'h1f18);
    map(root39, 0, 64'h0000_0000_2000_0000, 64'h8500_0000, 0, PTE_V | PTE_RWXAD);
    xaccess(0, 64'h0000_0000_2000_0000, 1'b0, 3, misses);
    csr_write('h3a0, 64'h1f1f);
    gct_flush.valid <= 1'b1;
    @(posedge clk);
    gct_flush.valid <= 1'b0;
    err_addr[pte_addr_of(root39, 0, 64'h0000_0000_2000_0000, 0)] = 1'b1;
    xaccess(1, 64'h0000_0000_2000_0000, 1'b1, 3, misses);
    err_addr.delete();
    gct_flush.valid <= 1'b1;
    @(posedge clk);
    gct_flush.valid <= 1'b0;
    xaccess(1, 64'h0000_0000_2000_0000, 1'b1, 3, misses);

    // Fetch through the ITLB path
    check_itlb(64'h0000_0000_1000_4010);
    check_itlb(64'h0000_0000_4021_0000);
    check_itlb(64'h0000_0000_1000_9000);
    check_itlb(64'h0000_0000_1000_0000);

    // FENCES
    // Address and ASID: a remapped page is seen only after its fence
    map(root39, 0, 64'h0000_0000_1000_0000, 64'h8900_0000, 0, PTE_V | PTE_RWXAD);
    expect_miss(0, 64'h0000_0000_1000_0000, 1'b0, "stale entry before the fence");
    fence(1'b1, 64'h0000_0000_1000_0000, 1'b1, 1, took);
    $display("tb: fence by address took %0d cycles", took);
    xaccess(0, 64'h0000_0000_1000_0000, 1'b0, 3, misses);
    checks++;
    if (misses == 0) begin
      errors++;
      $error("page named by the fence still hit");
    end

    // ASID only: global entries stay
    xaccess(0, 64'h0000_0000_1000_8000, 1'b0, 3, misses);
    xaccess(1, 64'h0000_0000_4021_0000, 1'b0, 3, misses);
    fence(1'b0, 0, 1'b1, 1, took);
    $display("tb: fence by ASID took %0d cycles", took);
    expect_miss(0, 64'h0000_0000_1000_8000, 1'b0, "global entry after an ASID fence");
    expect_miss(0, 64'h0000_0000_1000_0000, 1'b1, "ASID entry after an ASID fence");
    expect_miss(1, 64'h0000_0000_4021_0000, 1'b1, "superpage after an ASID fence");

    // Another ASID does not see ASID 1's entries
    xaccess(0, 64'h0000_0000_1000_0000, 1'b0, 3, misses);
    set_satp(SATP_MODE_SV39, root39, 2);
    expect_miss(0, 64'h0000_0000_1000_0000, 1'b1, "entry of another ASID");
    expect_miss(0, 64'h0000_0000_1000_8000, 1'b0, "global entry in another ASID");
    fence(1'b1, 64'h0000_0000_1000_0000, 1'b0, 0, took);
    set_satp(SATP_MODE_SV39, root39, 1);
    expect_miss(0, 64'h0000_0000_1000_0000, 1'b1, "page named by an address fence, any ASID");

    // Everything
    fence(1'b0, 0, 1'b0, 0, took);
    $display("tb: full fence took %0d cycles", took);
    expect_miss(0, 64'h0000_0000_1000_8000, 1'b1, "global entry after a full fence");

    // Sv48 and the pieces of a 512 GiB page (review case R6)
    cur_root = root48;
    cur_sv48 = 1'b1;
    map(root48, 1, 64'h0000_0080_0000_0000, 64'h0000_0000_0000, 3, PTE_V | PTE_RWXAD);
    map(root48, 1, 64'h0000_0000_1000_0000, 64'h8100_0000, 0, PTE_V | PTE_RWXAD);
    set_satp(SATP_MODE_SV48, root48, 3);
    set_mode(PRIV_S, SATP_MODE_SV48);
    csr_write('h3a0, 64'h1f1f);
    xaccess(0, 64'h0000_0080_8000_0000, 1'b0, 3, misses);
    xaccess(1, 64'h0000_0081_8000_0008, 1'b1, 3, misses);
    xaccess(0, 64'h0000_0000_1000_0008, 1'b0, 3, misses);
    xaccess(0, 64'h0000_8000_0000_0000, 1'b0, 3, misses);   // not canonical in Sv48
    expect_miss(1, 64'h0000_0080_8000_0000, 1'b0, "first piece cached");
    expect_miss(1, 64'h0000_0081_8000_0000, 1'b0, "second piece cached");
    fence(1'b1, 64'h0000_0080_8000_0000, 1'b1, 3, took);
    expect_miss(1, 64'h0000_0081_8000_0000, 1'b1, "other piece after the address fence");
    expect_miss(0, 64'h0000_0000_1000_0000, 1'b0, "unrelated page after the address fence");

    // Both walkers busy, a third miss waits, a fourth joins
    fence(1'b0, 0, 1'b0, 0, took);
    walk_latency_min = 20;
    walk_latency_max = 40;
    walk_in_flight_max = 0;
    map(root48, 1, 64'h0000_0000_3000_0000, 64'h8600_0000, 0, PTE_V | PTE_RWXAD);
    map(root48, 1, 64'h0000_0000_3000_1000, 64'h8600_1000, 0, PTE_V | PTE_RWXAD);
    map(root48, 1, 64'h0000_0000_3000_2000, 64'h8600_2000, 0, PTE_V | PTE_RWXAD | PTE_U);
    fork
      xaccess(0, 64'h0000_0000_3000_0000, 1'b0, 3, misses);
      xaccess(1, 64'h0000_0000_3000_1000, 1'b0, 3, misses);
      check_itlb(64'h0000_0000_3000_2000);
    join
    checks++;
    if (walk_in_flight_max != 2) begin
      errors++;
      $error("walks in flight at most %0d, expected 2", walk_in_flight_max);
    end
    fence(1'b0, 0, 1'b0, 0, took);
    walk_reads = 0;
    fork
      xaccess(0, 64'h0000_0000_3000_0008, 1'b0, 3, misses);
      xaccess(1, 64'h0000_0000_3000_0010, 1'b1, 3, misses);
    join
    checks++;
    if (walk_reads != 4) begin
      errors++;
      $error("two misses to one page made %0d reads, expected one walk of 4", walk_reads);
    end

    // SFENCE.VMA during a walk: the walk is discarded and fills nothing
    walk_latency_min = 60;
    walk_latency_max = 60;
    map(root48, 1, 64'h0000_0000_3000_3000, 64'h8600_3000, 0, PTE_V | PTE_RWXAD);
    fork
      begin
        tlb_resp_t answer;
        lookup(0, 64'h0000_0000_3000_3000, 1'b0, 3, answer);
      end
      begin
        repeat (20) @(posedge clk);
        fence(1'b0, 0, 1'b0, 0, took);
      end
    join
    checks++;
    if (took < 30) begin
      errors++;
      $error("fence ended after %0d cycles with a PTE read outstanding", took);
    end
    walk_latency_min = 2;
    walk_latency_max = 6;
    expect_miss(0, 64'h0000_0000_3000_3000, 1'b1, "page of a discarded walk");

    // A fence in the cycle a PTE read is taken: its late answer must not
    // reach the walk that follows on the same walker
    walk_latency_min = 30;
    walk_latency_max = 30;
    map(root48, 1, 64'h0000_0000_3000_5000, 64'h8600_5000, 0, PTE_V | PTE_RWXAD);
    map(root48, 1, 64'h0000_0000_3000_6000, 64'h8600_6000, 0, PTE_V | PTE_RWXAD);
    fork
      begin
        tlb_resp_t answer;
        lookup(0, 64'h0000_0000_3000_5000, 1'b0, 3, answer);
      end
      begin
        @(negedge clk);
        while (!(walk_req.valid && walk_ready)) begin
          @(negedge clk);
        end
        sfence          = '0;
        sfence.valid    = 1'b1;
        @(negedge clk);
        sfence          = '0;
        while (!sfence_done) begin
          @(negedge clk);
        end
      end
    join
    walk_latency_min = 2;
    walk_latency_max = 6;
    xaccess(0, 64'h0000_0000_3000_6000, 1'b0, 3, misses);
    xaccess(1, 64'h0000_0000_3000_5000, 1'b0, 3, misses);

    // Review case R4: a fetch miss during an ASID sweep waits for its end
    map(root48, 1, 64'h0000_0000_3000_4000, 64'h8600_4000, 0, PTE_V | PTE_RWXAD);
    check_itlb(64'h0000_0000_3000_4000);
    xaccess(0, 64'h0000_0000_3000_4000, 1'b0, 3, misses);
    map(root48, 1, 64'h0000_0000_3000_4000, 64'h8700_4000, 0, PTE_V | PTE_RWXAD);
    fork
      fence(1'b0, 0, 1'b1, 3, took);
      begin
        repeat (10) @(posedge clk);
        check_itlb(64'h0000_0000_3000_4000);
      end
    join

    // Random pages, sizes and flags on both pipes and fetch
    walk_latency_min = 1;
    walk_latency_max = 12;
    walk_ready_pct   = 70;
    for (int round = 0; round < 6; round++) begin
      longint unsigned vas[$];
      reset_all();
      walk_ready_pct = 70;
      root48   = new_table();
      cur_root = root48;
      cur_sv48 = round % 2;
      for (int k = 0; k < 24; k++) begin
        longint unsigned va;
        longint unsigned pa;
        longint unsigned flags;
        int              level;
        level = ($urandom % 4 == 0) ? 1 + ($urandom % (cur_sv48 ? 3 : 2)) : 0;
        va    = ({$urandom, $urandom} & (cur_sv48 ? 64'h7fff_ffff_f000 : 64'h3f_ffff_f000))
                & ~((64'd1 << (12 + 9 * level)) - 1);
        pa    = (64'h8000_0000 + (longint'($urandom % 256) << 30)) & ~((64'd1 << (12 + 9 * level)) - 1);
        if (level == 3) begin
          pa = 64'h0;
        end
        if ($urandom % 8 == 0) begin
          pa = pa | (64'd1 << 48);
        end
        flags = PTE_V | (($urandom % 8 == 0) ? 64'h0 : PTE_A) | (($urandom % 4 == 0) ? 64'h0 : PTE_D)
                | PTE_R | (($urandom % 2) ? PTE_W : 64'h0) | (($urandom % 2) ? PTE_X : 64'h0)
                | (($urandom % 4 == 0) ? PTE_U : 64'h0) | (($urandom % 4 == 0) ? PTE_G : 64'h0);
        if ($urandom % 10 == 0) begin
          flags = flags & ~PTE_V;
        end
        map(root48, cur_sv48, va, pa, level, flags);
        vas.push_back(va);
      end
      set_satp(cur_sv48 ? SATP_MODE_SV48 : SATP_MODE_SV39, root48, round);
      for (int k = 0; k < 60; k++) begin
        longint unsigned va;
        priv_e           priv;
        va   = vas[$urandom % vas.size()] + (($urandom % 4096) & ~64'h7);
        priv = ($urandom % 3 == 0) ? PRIV_U : PRIV_S;
        set_mode(priv, cur_sv48 ? SATP_MODE_SV48 : SATP_MODE_SV39);
        gct_csr.sum = $urandom % 2;
        gct_csr.mxr = $urandom % 2;
        case ($urandom % 6)
          0: begin
            int took_random;
            fence($urandom % 2, va, $urandom % 2, round, took_random);
          end
          1: check_itlb(va);
          default: xaccess(k % 2, va, $urandom % 2, 3, misses);
        endcase
      end
    end
  endtask

  // ==========================================================================
  // LEAVES ABOVE 48 BITS
  // ==========================================================================
  // A leaf whose page lies above the physical range is judged for the access
  // first, so a refusal is a page fault and only an allowed access takes the
  // access fault. The causes are the privileged specification's.
  localparam longint unsigned WIDE_PA = 64'h1_0000_0000_0000;

  task automatic wide_expect(string what, longint unsigned va, bit store, tlb_resp_t answer,
                             int want);
    checks++;
    if (answer.miss || !answer.exc.valid || (int'(answer.exc.cause) != want)) begin
      errors++;
      $error("%s: %s va %016h: miss %0d exc %0d cause %0d, expected cause %0d", what,
             store ? "store" : "load", va, answer.miss, answer.exc.valid, answer.exc.cause, want);
    end
  endtask

  task automatic wide_access(string what, int pipe, longint unsigned va, bit store, int want);
    tlb_resp_t answer;
    int        tries;
    lookup(pipe, va, store, 3, answer);
    tries = 0;
    while (answer.miss && (tries < 8)) begin
      tries++;
      wait_fill();
      lookup(pipe, va, store, 3, answer);
    end
    wide_expect(what, va, store, answer, want);
  endtask

  // A load and a store of one page missing in the same cycle
  task automatic wide_pair(string what, longint unsigned va, int want_load, int want_store);
    tlb_resp_t answer[2];
    int        tries;
    fork
      lookup(0, va, 1'b0, 3, answer[0]);
      lookup(1, va + 8, 1'b1, 3, answer[1]);
    join
    tries = 0;
    while ((answer[0].miss || answer[1].miss) && (tries < 8)) begin
      tries++;
      wait_fill();
      fork
        if (answer[0].miss) lookup(0, va, 1'b0, 3, answer[0]);
        if (answer[1].miss) lookup(1, va + 8, 1'b1, 3, answer[1]);
      join
    end
    wide_expect(what, va, 1'b0, answer[0], want_load);
    wide_expect(what, va + 8, 1'b1, answer[1], want_store);
  endtask

  task automatic wide_fetch(string what, longint unsigned va, int want);
    itlb_fill_t got;
    itlb_miss(va, got);
    checks++;
    if (!got.exc.valid || (int'(got.exc.cause) != want)) begin
      errors++;
      $error("%s: fetch va %016h: exc %0d cause %0d, expected cause %0d", what, va, got.exc.valid,
             got.exc.cause, want);
    end
  endtask

  task automatic wide_leaf_tests(bit sv48);
    longint unsigned root;
    logic [3:0]      mode;
    string           name;

    reset_all();
    walk_latency_min = 2;
    walk_latency_max = 6;
    walk_ready_pct   = 100;
    root     = new_table();
    cur_root = root;
    cur_sv48 = sv48;
    mode     = sv48 ? SATP_MODE_SV48 : SATP_MODE_SV39;
    name     = sv48 ? "Sv48 wide leaf" : "Sv39 wide leaf";

    map(root, sv48, 64'h4200_0000, WIDE_PA, 0, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D);
    map(root, sv48, 64'h4200_1000, WIDE_PA, 0, PTE_V | PTE_R | PTE_A | PTE_D);
    map(root, sv48, 64'h4200_2000, WIDE_PA, 0, PTE_V | PTE_X | PTE_A);
    map(root, sv48, 64'h4200_3000, WIDE_PA, 0, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A);
    map(root, sv48, 64'h4200_4000, WIDE_PA, 0, PTE_V | PTE_R | PTE_W | PTE_X | PTE_D);
    map(root, sv48, 64'h4200_5000, WIDE_PA, 0, PTE_V | PTE_RWXAD | PTE_U);
    map(root, sv48, 64'h4200_6000, WIDE_PA, 0, PTE_V | PTE_RWXAD);
    map(root, sv48, 64'h4200_7000, WIDE_PA, 0, PTE_V | PTE_R | PTE_A | PTE_D);
    map(root, sv48, 64'h4240_0000, WIDE_PA, 1, PTE_V | PTE_R | PTE_A | PTE_D);
    map(root, sv48, 64'h1_0000_0000, WIDE_PA, 2, PTE_V | PTE_X | PTE_A);
    if (sv48) begin
      map(root, sv48, 64'h0100_0000_0000, WIDE_PA, 3, PTE_V | PTE_R | PTE_W | PTE_A);
    end

    set_satp(mode, root, 5);
    set_mode(PRIV_S, mode);
    gct_csr.sum = 1'b0;
    gct_csr.mxr = 1'b0;

    // Execute refused, read and write allowed
    wide_fetch(name, 64'h4200_0000, 12);
    wide_access(name, 0, 64'h4200_0008, 1'b0, 5);
    wide_access(name, 1, 64'h4200_0010, 1'b1, 7);

    // Write refused
    wide_access(name, 0, 64'h4200_1000, 1'b1, 15);
    wide_access(name, 1, 64'h4200_1008, 1'b0, 5);
    wide_fetch(name, 64'h4200_1000, 12);

    // Read refused without MXR, allowed with it; execute allowed
    wide_access(name, 0, 64'h4200_2000, 1'b0, 13);
    wide_access(name, 1, 64'h4200_2000, 1'b1, 15);
    wide_fetch(name, 64'h4200_2000, 1);
    gct_csr.mxr = 1'b1;
    wide_access(name, 0, 64'h4200_2008, 1'b0, 5);
    gct_csr.mxr = 1'b0;
    wide_access(name, 1, 64'h4200_2010, 1'b0, 13);

    // D clear on a store, A clear on every access
    wide_access(name, 0, 64'h4200_3000, 1'b1, 15);
    wide_access(name, 1, 64'h4200_3008, 1'b0, 5);
    wide_fetch(name, 64'h4200_3000, 1);
    wide_access(name, 0, 64'h4200_4000, 1'b0, 13);
    wide_access(name, 1, 64'h4200_4000, 1'b1, 15);
    wide_fetch(name, 64'h4200_4000, 12);

    // U page from S, with and without SUM, and from U
    wide_access(name, 0, 64'h4200_5000, 1'b0, 13);
    wide_access(name, 1, 64'h4200_5008, 1'b1, 15);
    wide_fetch(name, 64'h4200_5000, 12);
    gct_csr.sum = 1'b1;
    wide_access(name, 0, 64'h4200_5010, 1'b0, 5);
    wide_access(name, 1, 64'h4200_5018, 1'b1, 7);
    wide_fetch(name, 64'h4200_5000, 12);
    gct_csr.sum = 1'b0;
    set_mode(PRIV_U, mode);
    wide_access(name, 0, 64'h4200_5020, 1'b0, 5);
    wide_access(name, 1, 64'h4200_5028, 1'b1, 7);
    wide_fetch(name, 64'h4200_5000, 1);

    // S page from U
    wide_access(name, 0, 64'h4200_6000, 1'b0, 13);
    wide_access(name, 1, 64'h4200_6008, 1'b1, 15);
    wide_fetch(name, 64'h4200_6000, 12);
    set_mode(PRIV_S, mode);
    wide_fetch(name, 64'h4200_6000, 1);

    // A load and a store that miss together get their own verdicts
    wide_pair(name, 64'h4200_7000, 5, 15);

    // Superpages
    wide_access(name, 0, 64'h4240_0000, 1'b1, 15);
    wide_access(name, 1, 64'h4248_0000, 1'b0, 5);
    wide_fetch(name, 64'h4250_0000, 12);
    wide_access(name, 0, 64'h1_2000_0000, 1'b0, 13);
    wide_fetch(name, 64'h1_3000_0000, 1);
    if (sv48) begin
      wide_access(name, 0, 64'h0100_0000_1000, 1'b1, 15);
      wide_access(name, 1, 64'h0100_0000_2000, 1'b0, 5);
      wide_fetch(name, 64'h0100_0000_3000, 12);
    end
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    ref_pmp  = new();
    errors   = 0;
    checks   = 0;
    cycle    = 0;
    rst_n    = 1'b0;
    gct_csr  = '0;
    gct_csr.priv    = PRIV_M;
    gct_csr.ls_priv = PRIV_M;
    gct_flush = '0;
    csr_bus  = '0;
    sfence   = '0;
    req      = '0;
    itlb_req = '0;
    fetch_pmp = '0;
    walk_latency_min = 2;
    walk_latency_max = 6;
    walk_ready_pct   = 100;
    walk_reads       = 0;
    walk_in_flight   = 0;
    walk_in_flight_max = 0;
    pending_valid[0] = 1'b0;
    pending_valid[1] = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    pmp_tests();
    translation_tests();
    wide_leaf_tests(1'b0);
    wide_leaf_tests(1'b1);

    $display("tb: %0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

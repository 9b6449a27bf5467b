// Random testbench of Sv39 and Sv48 translation in the MMU against its transaction-level model.
module tb_mmu_rand;

  import enc_pkg::*;
  import enc_mmu_model_pkg::*;

  localparam int unsigned ROUNDS         = 24;
  localparam int unsigned ROUND_CYCLES   = 1500;
  localparam int unsigned PAGES          = 40;
  localparam int unsigned FILL_TIMEOUT   = 4000;
  localparam int unsigned FENCE_TIMEOUT  = 4000;
  localparam int unsigned OPS_PER_PIPE   = 8;
  localparam longint unsigned TABLE_POOL = 64'h0000_6000_0000;

  // ==========================================================================
  // CLOCK AND RESET
  // ==========================================================================
  logic clk;
  logic rst_n;
  int   errors;
  int   checks;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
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
  logic                           fetch_fault;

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
  // MODEL AND PAGE TABLES
  // ==========================================================================
  enc_mmu_model model;

  typedef struct {
    longint unsigned vaddr;
    int              level;
    bit              is_global;
    int              owner;      // address space of a non-global page
  } page_t;

  page_t           pages [$];
  longint unsigned next_table;
  longint unsigned roots [2];
  logic [ASID_W-1:0] asids [2];
  int              satp_mode;
  int              space;

  function automatic longint unsigned pte_address(longint unsigned table_base,
                                                   longint unsigned vaddr, int level);
    return table_base + (((vaddr >> (12 + 9 * level)) & 64'h1FF) << 3);
  endfunction

  function automatic longint unsigned new_table();
    longint unsigned base;
    base = next_table;
    next_table += 64'h1000;
    return base;
  endfunction

  function automatic int top_level();
    return (satp_mode == int'(SATP_MODE_SV48)) ? 3 : 2;
  endfunction

  // Random canonical address of the current mode, aligned to a level
  function automatic longint unsigned random_vaddr(int level);
    longint unsigned vaddr;
    int              top;
    top = (satp_mode == int'(SATP_MODE_SV48)) ? 47 : 38;
    vaddr = {$urandom, $urandom};
    vaddr &= (64'd1 << (top + 1)) - 1;
    if (vaddr[top]) begin
      vaddr |= ~((64'd1 << (top + 1)) - 1);
    end
    return vaddr & ~((64'd1 << (12 + 9 * level)) - 1);
  endfunction

  function automatic longint unsigned random_leaf(int level, bit is_global, bit user);
    longint unsigned ppn;
    longint unsigned pte;
    int              kind;
    ppn = {$urandom, $urandom} & ((64'd1 << PPN_W) - 1);
    ppn &= ~((64'd1 << (9 * level)) - 1);
    if ($urandom_range(0, 3) != 0) begin
      ppn = (ppn & 64'hF_FFFF) | 64'h8_0000;
      ppn &= ~((64'd1 << (9 * level)) - 1);
    end
    if ((level == 0) && (model.pmp_denied_page != 0) && ($urandom_range(0, 15) == 0)) begin
      ppn = model.pmp_denied_page >> 12;
    end
    kind = $urandom_range(0, 9);
    case (kind)
      0:       pte = PTE_X;
      1:       pte = PTE_R;
      2, 3:    pte = PTE_R | PTE_W;
      4:       pte = PTE_R | PTE_X;
      default: pte = PTE_R | PTE_W | PTE_X;
    endcase
    pte |= PTE_V | (ppn << PTE_PPN_LSB);
    if ($urandom_range(0, 9) != 0) pte |= PTE_A;
    if ($urandom_range(0, 4) != 0) pte |= PTE_D;
    if (is_global) pte |= PTE_G;
    if (user) pte |= PTE_U;

    // Rare broken leaves: reserved bits, misaligned superpage, W without R,
    // a physical page above 48 bits
    case ($urandom_range(0, 39))
      0: pte |= 64'h1 << 54;
      1: if (level > 0) pte |= 64'h1 << PTE_PPN_LSB;
      2: pte = (pte & ~PTE_R) | PTE_W;
      3: pte |= 64'h1 << (PTE_PPN_LSB + PPN_W + $urandom_range(0, 7));
      default: ;
    endcase
    return pte;
  endfunction

  // Enters a leaf, making pointer tables on the way. Gives up where another
  // leaf or table is in the way. A trial changes nothing.
  function automatic bit map_page(longint unsigned root, longint unsigned vaddr, int level,
                                  longint unsigned leaf, bit trial = 1'b0);
    longint unsigned table_base;
    longint unsigned entry;
    longint unsigned pte;
    table_base = root;
    for (int l = top_level(); l > level; l--) begin
      entry = pte_address(table_base, vaddr, l);
      pte = model.read(entry);
      if ((pte == 0) && trial) begin
        return 1'b1;
      end else if (pte == 0) begin
        pte = ((new_table() >> 12) << PTE_PPN_LSB) | PTE_V;
        model.write(entry, pte);
      end else if ((pte & (PTE_R | PTE_W | PTE_X)) != 0) begin
        return 1'b0;
      end
      table_base = ((pte >> PTE_PPN_LSB) & ((64'd1 << PPN_W) - 1)) << 12;
    end
    entry = pte_address(table_base, vaddr, level);
    if (model.read(entry) != 0) begin
      return 1'b0;
    end
    if (!trial) begin
      model.write(entry, leaf);
    end
    return 1'b1;
  endfunction

  // Address of the page's leaf in one address space, 0 where that space
  // has no table path down to the page's level
  function automatic longint unsigned leaf_address(longint unsigned root, page_t page);
    longint unsigned table_base;
    longint unsigned pte;
    table_base = root;
    for (int l = top_level(); l > page.level; l--) begin
      pte = model.read(pte_address(table_base, page.vaddr, l));
      if ((pte & (PTE_V | PTE_R | PTE_W | PTE_X)) != PTE_V) begin
        return 0;
      end
      table_base = ((pte >> PTE_PPN_LSB) & ((64'd1 << PPN_W) - 1)) << 12;
    end
    return pte_address(table_base, page.vaddr, page.level);
  endfunction

  // Two address spaces with their own ASIDs. Global pages are entered in
  // both with the same leaf, as software must keep them.
  task automatic build_tables();
    page_t page;
    longint unsigned leaf;
    int    max_level;
    model.clear();
    pages.delete();
    next_table = TABLE_POOL;
    roots[0] = new_table();
    roots[1] = new_table();
    asids[0] = 16'($urandom_range(1, 6));
    asids[1] = asids[0] + 16'd1;
    max_level = top_level();
    for (int i = 0; i < PAGES; i++) begin
      page.level  = $urandom_range(0, 9) < 6 ? 0 : $urandom_range(1, max_level);
      page.vaddr  = random_vaddr(page.level);
      page.is_global = $urandom_range(0, 3) == 0;
      leaf = random_leaf(page.level, page.is_global, $urandom_range(0, 1));
      if (page.is_global) begin
        if (map_page(roots[0], page.vaddr, page.level, leaf, 1'b1)
            && map_page(roots[1], page.vaddr, page.level, leaf, 1'b1)) begin
          void'(map_page(roots[0], page.vaddr, page.level, leaf));
          void'(map_page(roots[1], page.vaddr, page.level, leaf));
          pages.push_back(page);
        end
      end else begin
        page.owner = i % 2;
        if (map_page(roots[page.owner], page.vaddr, page.level, leaf)) begin
          pages.push_back(page);
        end
      end
    end

    // A few walk reads end in a bus error
    for (int i = 0; i < 2; i++) begin
      model.bus_error[(TABLE_POOL + 64'h1000 * $urandom_range(2, 20)
                       + 8 * $urandom_range(0, 511)) & ~64'h7] = 1'b1;
    end
  endtask

  function automatic context_t current_context(bit fetch);
    context_t state;
    state.priv      = fetch ? int'(gct_csr.priv) : int'(gct_csr.ls_priv);
    state.sum       = gct_csr.sum;
    state.mxr       = gct_csr.mxr;
    state.satp_mode = int'(gct_csr.satp_mode);
    state.root_ppn  = longint'(gct_csr.satp_ppn);
    return state;
  endfunction

  // Request addresses: mostly inside mapped pages, some anywhere, some
  // outside the canonical range
  function automatic longint unsigned request_vaddr();
    page_t page;
    int    pick;
    pick = $urandom_range(0, 19);
    if ((pick < 16) && (pages.size() != 0)) begin
      page = pages[$urandom_range(0, pages.size() - 1)];
      return page.vaddr | ({$urandom, $urandom} & ((64'd1 << (12 + 9 * page.level)) - 1) & ~64'h7);
    end else if (pick < 19) begin
      return random_vaddr(0) | ($urandom_range(0, 511) << 3);
    end
    return random_vaddr(0) ^ (64'h1 << $urandom_range(48, 62));
  endfunction

  // ==========================================================================
  // WALK MEMORY
  // ==========================================================================
  // Answers each walker's read after 1 to 12 cycles, the two walkers in any
  // order, with random ready
  localparam int unsigned WALKERS = 2;

  longint unsigned walk_address [WALKERS];
  longint unsigned walk_due [WALKERS];
  bit              walk_open [WALKERS];
  int unsigned     walk_reads;
  int unsigned     both_open;
  int unsigned     walks_at_fence;
  bit              hold_ready;
  bit              fence_hold_all;

  always @(posedge clk) begin
    int first;
    walk_resp <= '0;
    if (!rst_n) begin
      walk_ready <= 1'b0;
      for (int w = 0; w < WALKERS; w++) begin
        walk_open[w] = 1'b0;
      end
    end else begin
      if (walk_req.valid && walk_ready) begin
        if (walk_open[walk_req.id]) begin
          errors++;
          $display("MISMATCH cycle %0d walker %0d sent a read of %012h while its read of %012h, due at cycle %0d, is open",
                   cycle, walk_req.id, walk_req.paddr, walk_address[walk_req.id],
                   walk_due[walk_req.id]);
        end
        walk_open[walk_req.id]    = 1'b1;
        walk_address[walk_req.id] = 64'(walk_req.paddr);
        walk_due[walk_req.id]     = cycle + 64'($urandom_range(1, 12));
        walk_reads++;
      end
      if (walk_open[0] && walk_open[1]) begin
        both_open++;
      end

      // One response a cycle, from a random walker that is due
      first = $urandom_range(0, 1);
      for (int k = 0; k < WALKERS; k++) begin
        int w;
        w = (first + k) % WALKERS;
        if (walk_open[w] && (cycle >= walk_due[w])) begin
          walk_resp.valid <= 1'b1;
          walk_resp.id    <= 1'(w);
          walk_resp.data  <= model.read(walk_address[w]);
          walk_resp.err   <= model.bus_error.exists(walk_address[w] & ~64'h7);
          walk_open[w] = 1'b0;
          break;
        end
      end
      walk_ready <= ($urandom_range(0, 3) != 0) && !hold_ready;
    end
  end

  // ==========================================================================
  // LOAD PIPES
  // ==========================================================================
  // Each pipe issues one request a cycle at most. A miss waits for a fill
  // pulse and is sent again. A request issued before the last fence or
  // state change is dropped unchecked, as a flush would drop it.
  typedef struct {
    longint unsigned vaddr;
    bit              store;
    mem_size_e       size;
    longint unsigned issued;
    longint unsigned missed;
  } op_t;

  op_t             waiting [NUM_LS_PIPES][$];
  op_t             ready_ops [NUM_LS_PIPES][$];
  op_t             in_flight [NUM_LS_PIPES][$];
  bit              issue_enable;
  longint unsigned epoch_cycle;
  longint unsigned last_fill;
  int unsigned     misses;
  int unsigned     most_waiting;
  int unsigned     tera_hits;
  int unsigned     global_crossings;

  int unsigned outcomes [3];

  // A global leaf may be used in either address space, and the two paths
  // to it can differ in PMP and bus errors. Where this space's walk fails on
  // the path, the other space's result stands when it reaches a global leaf.
  function automatic translation_t other_space(longint unsigned vaddr, access_kind_e access,
                                               bit fetch);
    context_t     state;
    translation_t result;
    state = current_context(fetch);
    state.root_ppn = roots[1 - space] >> 12;
    result = fetch ? model.walk(vaddr, state) : model.translate(vaddr, access, state);
    if ((result.pte & PTE_G) == 0) begin
      result.kind = RESULT_ACCESS_FAULT;
      result.level = -1;
    end
    return result;
  endfunction

  function automatic bit load_matches(int pipe, translation_t wanted, access_kind_e access);
    if (wanted.kind == RESULT_OK) begin
      return !resp[pipe].exc.valid && (64'(resp[pipe].paddr) == wanted.paddr)
             && (resp[pipe].io == (wanted.paddr < 64'(IO_LIMIT)));
    end
    return resp[pipe].exc.valid
           && (int'(resp[pipe].exc.cause) == enc_mmu_model::exception_cause(access, wanted.kind));
  endfunction

  function automatic void check_load(int pipe, op_t op);
    translation_t wanted;
    translation_t other;
    int           cause;
    wanted = model.translate(op.vaddr, op.store ? ACCESS_STORE : ACCESS_LOAD,
                             current_context(1'b0));
    if ((wanted.kind == RESULT_ACCESS_FAULT) && (wanted.pte == 0)
        && !load_matches(pipe, wanted, op.store ? ACCESS_STORE : ACCESS_LOAD)) begin
      other = other_space(op.vaddr, op.store ? ACCESS_STORE : ACCESS_LOAD, 1'b0);
      if ((other.level >= 0) && load_matches(pipe, other, op.store ? ACCESS_STORE : ACCESS_LOAD)) begin
        wanted = other;
        global_crossings++;
      end
    end
    checks++;
    outcomes[int'(wanted.kind)]++;
    if ((wanted.kind == RESULT_OK) && (wanted.level == 3)) begin
      tera_hits++;
    end
    if (wanted.kind == RESULT_OK) begin
      if (resp[pipe].exc.valid || (64'(resp[pipe].paddr) != wanted.paddr)
          || (resp[pipe].io != (wanted.paddr < 64'(IO_LIMIT)))) begin
        errors++;
        $display("MISMATCH cycle %0d pipe %0d %s %016h: paddr %012h fault %0d cause %0d, expected paddr %012h",
                 cycle, pipe, op.store ? "store" : "load", op.vaddr, resp[pipe].paddr,
                 resp[pipe].exc.valid, resp[pipe].exc.cause, wanted.paddr);
      end
    end else begin
      cause = enc_mmu_model::exception_cause(op.store ? ACCESS_STORE : ACCESS_LOAD, wanted.kind);
      if (!resp[pipe].exc.valid || (int'(resp[pipe].exc.cause) != cause)) begin
        errors++;
        $display("MISMATCH cycle %0d pipe %0d %s %016h: paddr %012h fault %0d cause %0d, expected cause %0d",
                 cycle, pipe, op.store ? "store" : "load", op.vaddr, resp[pipe].paddr,
                 resp[pipe].exc.valid, resp[pipe].exc.cause, cause);
      end
    end
  endfunction

  always @(posedge clk) begin
    op_t op;
    int  count;
    if (!rst_n) begin
      req <= '0;
      for (int p = 0; p < NUM_LS_PIPES; p++) begin
        waiting[p].delete();
        ready_ops[p].delete();
        in_flight[p].delete();
      end
    end else begin
      if (fill) begin
        last_fill = cycle;
        for (int p = 0; p < NUM_LS_PIPES; p++) begin
          while (waiting[p].size() != 0) begin
            ready_ops[p].push_back(waiting[p].pop_front());
          end
        end
      end

      for (int p = 0; p < NUM_LS_PIPES; p++) begin
        // A2 of the request issued three edges ago
        if ((in_flight[p].size() != 0) && (cycle == in_flight[p][0].issued + 3)) begin
          op = in_flight[p].pop_front();
          if (op.issued < epoch_cycle) begin
            // dropped by a fence or state change
          end else if (!resp[p].valid) begin
            errors++;
            $display("MISMATCH cycle %0d pipe %0d: no response in A2 for %016h", cycle, p,
                     op.vaddr);
          end else if (resp[p].miss) begin
            misses++;
            op.missed = cycle;
            if (last_fill >= op.issued) begin
              ready_ops[p].push_back(op);
            end else begin
              waiting[p].push_back(op);
            end
          end else begin
            check_load(p, op);
          end
        end

        // Lost fills
        if ((waiting[p].size() != 0) && (cycle > waiting[p][0].missed + FILL_TIMEOUT)) begin
          errors++;
          $display("MISMATCH cycle %0d pipe %0d: %016h missed at cycle %0d and saw no fill",
                   cycle, p, waiting[p][0].vaddr, waiting[p][0].missed);
          void'(waiting[p].pop_front());
        end

        // A0
        req[p] <= '0;
        if ((ready_ops[p].size() != 0)
            || (issue_enable && (pipe_ops(p) < OPS_PER_PIPE) && ($urandom_range(0, 2) == 0))) begin
          if (ready_ops[p].size() != 0) begin
            op = ready_ops[p].pop_front();
          end else begin
            op.vaddr = request_vaddr();
            op.store = $urandom_range(0, 2) == 0;
            op.size  = mem_size_e'($urandom_range(0, 3));
            op.vaddr += $urandom_range(0, 7) & ~((1 << op.size) - 1);
          end
          op.issued = cycle;
          in_flight[p].push_back(op);
          req[p].valid <= 1'b1;
          req[p].vaddr <= op.vaddr;
          req[p].store <= op.store;
          req[p].size  <= op.size;
          req[p].ctx   <= '{virt: 1'b0, priv: gct_csr.ls_priv, hlvx: 1'b0};
        end
      end
      count = waiting[0].size() + waiting[1].size();
      if (count > most_waiting) begin
        most_waiting = count;
      end
    end
  end

  // The LQ holds 16 loads, so each pipe has at most 8 requests open
  function automatic int pipe_ops(int p);
    return waiting[p].size() + ready_ops[p].size() + in_flight[p].size();
  endfunction

  function automatic int ops_pending();
    int count;
    count = 0;
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      count += waiting[p].size() + ready_ops[p].size() + in_flight[p].size();
    end
    return count;
  endfunction

  // Drops every request in flight, as a redirect drops the loads behind it
  function automatic void drop_requests();
    epoch_cycle = cycle + 1;
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      waiting[p].delete();
      ready_ops[p].delete();
    end
  endfunction

  // ==========================================================================
  // FETCH
  // ==========================================================================
  // One ITLB miss at a time, held until its fill. A fill is checked against
  // the model without the permission checks, which the IFU makes. A miss
  // sent before a fence or state change may be answered either way, and
  // is not checked.
  longint unsigned itlb_vaddr;
  bit              itlb_busy;
  longint unsigned itlb_sent;
  int unsigned     itlb_fills;

  function automatic void check_fill();
    translation_t    wanted;
    longint unsigned mask;
    longint unsigned paddr;
    int              cause;
    wanted = model.walk(itlb_vaddr, current_context(1'b1));
    if ((wanted.kind == RESULT_ACCESS_FAULT) && (wanted.pte == 0) && !itlb_fill.exc.valid) begin
      translation_t other;
      other = other_space(itlb_vaddr, ACCESS_FETCH, 1'b1);
      if ((other.level >= 0) && (other.kind == RESULT_OK)) begin
        wanted = other;
        global_crossings++;
      end
    end
    checks++;
    itlb_fills++;
    if (itlb_fill.vaddr != itlb_vaddr) begin
      errors++;
      $display("MISMATCH cycle %0d itlb fill for %016h, expected %016h", cycle, itlb_fill.vaddr,
               itlb_vaddr);
    end else if (wanted.kind != RESULT_OK) begin
      cause = enc_mmu_model::exception_cause(ACCESS_FETCH, wanted.kind);
      if (!itlb_fill.exc.valid || (int'(itlb_fill.exc.cause) != cause)) begin
        errors++;
        $display("MISMATCH cycle %0d itlb %016h: fault %0d cause %0d, expected cause %0d", cycle,
                 itlb_vaddr, itlb_fill.exc.valid, itlb_fill.exc.cause, cause);
      end
    end else begin
      case (itlb_fill.size)
        PAGE_4K: mask = 64'hFFF;
        PAGE_2M: mask = 64'h1F_FFFF;
        PAGE_1G: mask = 64'h3FFF_FFFF;
        default: mask = 64'h7F_FFFF_FFFF;
      endcase
      paddr = ((64'(itlb_fill.ppn) << 12) & ~mask) | (itlb_vaddr & mask);
      if (itlb_fill.exc.valid || (paddr != wanted.paddr)
          || (itlb_fill.r != wanted.pte[1]) || (itlb_fill.w != wanted.pte[2])
          || (itlb_fill.x != wanted.pte[3]) || (itlb_fill.u != wanted.pte[4])
          || (mask > ((64'd1 << (12 + 9 * wanted.level)) - 1))) begin
        errors++;
        $display("MISMATCH cycle %0d itlb %016h: paddr %012h size %0d rwxu %b%b%b%b fault %0d, expected paddr %012h level %0d pte %016h",
                 cycle, itlb_vaddr, paddr, itlb_fill.size, itlb_fill.r, itlb_fill.w, itlb_fill.x,
                 itlb_fill.u, itlb_fill.exc.valid, wanted.paddr, wanted.level, wanted.pte);
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      itlb_req  <= '0;
      itlb_busy <= 1'b0;
    end else begin
      if (itlb_fill.valid && itlb_busy) begin
        if (itlb_sent >= epoch_cycle) begin
          check_fill();
        end
        itlb_req  <= '0;
        itlb_busy <= 1'b0;
      end else if (itlb_busy && (cycle > itlb_sent + FILL_TIMEOUT)) begin
        errors++;
        $display("MISMATCH cycle %0d itlb %016h sent at cycle %0d saw no fill", cycle,
                 itlb_vaddr, itlb_sent);
        itlb_req  <= '0;
        itlb_busy <= 1'b0;
      end else if (!itlb_busy && issue_enable && ($urandom_range(0, 7) == 0)) begin
        itlb_vaddr = request_vaddr() & ~64'h1;
        itlb_sent = cycle;
        itlb_req.valid <= 1'b1;
        itlb_req.vaddr <= itlb_vaddr;
        itlb_busy <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // CONTROL
  // ==========================================================================
  task automatic csr_write(int csr, longint unsigned value);
    @(posedge clk);
    csr_bus.we    <= 1'b1;
    csr_bus.addr  <= 12'(csr);
    csr_bus.wdata <= value;
    @(posedge clk);
    csr_bus.we    <= 1'b0;
  endtask

  task automatic quiet();
    issue_enable = 1'b0;
    for (int i = 0; (i < FILL_TIMEOUT) && ((ops_pending() != 0) || itlb_busy); i++) begin
      @(posedge clk);
    end
    if ((ops_pending() != 0) || itlb_busy) begin
      errors++;
      $display("MISMATCH cycle %0d still waiting after %0d cycles: %0d load-pipe requests, ITLB miss %0d (%016h)",
               cycle, FILL_TIMEOUT, ops_pending(), itlb_busy, itlb_vaddr);
    end
    repeat (4) @(posedge clk);
    drop_requests();
  endtask

  // Every write that changes translation ends with a refetch flush
  task automatic refetch();
    @(posedge clk);
    gct_flush.valid <= 1'b1;
    gct_flush.kind  <= FLUSH_REFETCH;
    @(posedge clk);
    gct_flush <= '0;
  endtask

  task automatic set_space(int which);
    space = which;
    @(posedge clk);
    gct_csr.satp_mode <= 4'(satp_mode);
    gct_csr.satp_asid <= asids[which];
    gct_csr.satp_ppn  <= SATP_PPN_W'(roots[which] >> 12);
    refetch();
  endtask

  // Half the rounds refuse S and U access to one table page with PMP entry
  // 0, which ends walks through it in an access fault
  task automatic set_pmp();
    longint unsigned page;
    page = 0;
    if ($urandom_range(0, 1) == 0) begin
      page = TABLE_POOL + 64'h1000 * $urandom_range(2, 6);
    end
    model.pmp_denied_page = page;
    csr_write(CSR_PMPADDR0, (page >> 2) | 64'h1FF);
    csr_write(CSR_PMPCFG0, (page != 0) ? 64'h18 : 64'h0);
  endtask

  task automatic set_privilege();
    priv_e privileges [3] = '{PRIV_U, PRIV_S, PRIV_M};
    @(posedge clk);
    gct_csr.priv    <= ($urandom_range(0, 1) == 0) ? PRIV_U : PRIV_S;
    gct_csr.ls_priv <= ($urandom_range(0, 9) == 0) ? PRIV_M : privileges[$urandom_range(0, 1)];
    gct_csr.sum     <= $urandom_range(0, 1);
    gct_csr.mxr     <= $urandom_range(0, 1);
    refetch();
  endtask

  int unsigned fence_forms [4];

  task automatic fence(bit has_addr, bit has_asid, longint unsigned vaddr,
                       logic [ASID_W-1:0] asid);
    int waited;
    fence_forms[{has_addr, has_asid}]++;

    // Half the fences, or every one with +FENCE_HOLD, find LS1 busy: no
    // walker read is accepted from two cycles before the request until done,
    // so walks wait in mid-flight
    hold_ready = fence_hold_all ? 1'b1 : 1'($urandom_range(0, 1));
    if (hold_ready) begin
      repeat (2) @(posedge clk);
    end
    if (walk_open[0] || walk_open[1]) begin
      walks_at_fence++;
    end
    @(posedge clk);
    // Requests sent before the fence may use the old tables
    drop_requests();
    sfence.valid    <= 1'b1;
    sfence.has_addr <= has_addr;
    sfence.has_asid <= has_asid;
    sfence.vaddr    <= vaddr;
    sfence.asid     <= asid;
    @(posedge clk);
    sfence <= '0;
    waited = 0;
    while (!sfence_done && (waited < FENCE_TIMEOUT)) begin
      @(posedge clk);
      waited++;
    end
    hold_ready = 1'b0;
    if (!sfence_done) begin
      errors++;
      $display("MISMATCH cycle %0d sfence saw no done", cycle);
    end
  endtask

  // Changes one leaf in memory while walks may be in flight, then fences
  // it with a random form that covers it. Requests in flight are dropped
  // first, so every later answer must show the new leaf.
  task automatic change_and_fence();
    page_t           page;
    longint unsigned entry;
    longint unsigned leaf;
    int              form;
    int              owner;
    if (pages.size() == 0) begin
      return;
    end
    page = pages[$urandom_range(0, pages.size() - 1)];
    form = $urandom_range(0, 3);
    owner = space;
    drop_requests();
    if (!page.is_global) begin
      owner = page.owner;
      entry = leaf_address(roots[owner], page);
      leaf = random_leaf(page.level, 1'b0, $urandom_range(0, 1));
      model.write(entry, ($urandom_range(0, 4) == 0) ? 64'h0 : leaf);
    end else if (form >= 2) begin
      // Fences that name an ASID leave global entries alone
      form -= 2;
    end
    if (page.is_global) begin
      leaf = random_leaf(page.level, 1'b1, $urandom_range(0, 1));
      model.write(leaf_address(roots[0], page), leaf);
      model.write(leaf_address(roots[1], page), leaf);
    end

    // Random virtual addresses inside a 512 GiB page for the marked pieces
    case (form)
      0: fence(1'b0, 1'b0, 0, 0);
      1: fence(1'b1, 1'b0, page.vaddr | ({$urandom, $urandom}
                                          & ((64'd1 << (12 + 9 * page.level)) - 1)), 0);
      2: fence(1'b0, 1'b1, 0, asids[owner]);
      default: fence(1'b1, 1'b1, page.vaddr | ({$urandom, $urandom}
                                                & ((64'd1 << (12 + 9 * page.level)) - 1)),
                     page.is_global ? asids[space] : asids[owner]);
    endcase
  endtask

  // ==========================================================================
  // TEST
  // ==========================================================================
  initial begin
    int fences;
    model = new();
    errors = 0;
    checks = 0;
    cycle = 0;
    rst_n = 1'b0;
    gct_csr = '0;
    gct_flush = '0;
    csr_bus = '0;
    sfence = '0;
    fetch_pmp = '0;
    issue_enable = 1'b0;
    hold_ready = 1'b0;
    fence_hold_all = $test$plusargs("FENCE_HOLD");
    epoch_cycle = 0;
    last_fill = 0;
    fences = 0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Entry 15 passes every access, walk reads included
    csr_write(CSR_PMPADDR0 + 15, 64'h003F_FFFF_FFFF_FFFF);
    csr_write(CSR_PMPCFG2, 64'h1F << 56);

    for (int round = 0; round < ROUNDS; round++) begin
      quiet();
      satp_mode = ($urandom_range(0, 1) == 0) ? int'(SATP_MODE_SV39) : int'(SATP_MODE_SV48);
      build_tables();
      set_pmp();
      set_privilege();
      set_space(0);
      fence(1'b0, 1'b0, 0, 0);
      drop_requests();
      issue_enable = 1'b1;
      for (int step = 0; step < ROUND_CYCLES / 50; step++) begin
        repeat (50) @(posedge clk);
        case ($urandom_range(0, 5))
          0: begin
            change_and_fence();
            fences++;
            issue_enable = 1'b1;
          end
          1: begin
            quiet();
            set_space(1 - space);
            issue_enable = 1'b1;
          end
          2: begin
            quiet();
            set_privilege();
            issue_enable = 1'b1;
          end
          default: ;
        endcase
      end
    end
    quiet();

    $display("tb_mmu_rand: %0d checks, %0d misses, %0d walk reads, %0d cycles with both walkers reading, %0d ITLB fills, %0d fences (%0d with a walk read open), at most %0d ops waiting",
             checks, misses, walk_reads, both_open, itlb_fills, fences, walks_at_fence,
             most_waiting);
    $display("tb_mmu_rand: load-pipe outcomes %0d translated (%0d in 512 GiB pages), %0d page faults, %0d access faults; fences without address or ASID %0d, ASID only %0d, address only %0d, both %0d; %0d answers from a global leaf of the other space",
             outcomes[0], tera_hits, outcomes[1], outcomes[2], fence_forms[0], fence_forms[1],
             fence_forms[2], fence_forms[3], global_crossings);
    if ((errors == 0) && (checks > 1000) && (both_open != 0) && (walks_at_fence != 0)) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $error("tb_mmu_rand failed");
    end
    $finish;
  end

  // Watchdog
  initial begin
    #50000000;
    $display("tb_mmu_rand: watchdog");
    $display("TEST FAILED");
    $error("tb_mmu_rand watchdog");
    $finish;
  end

endmodule

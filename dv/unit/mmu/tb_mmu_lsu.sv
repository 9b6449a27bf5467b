// Testbench of page walks whose PTE reads run through LS1 and the D-cache.
module tb_mmu_lsu #(
  // With the behavioural D-cache, some fills end in a bus error
  parameter bit FILL_ERRORS = 1'b0
);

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

  initial begin
    #5000000;
    $display("tb: watchdog");
    $display("TEST FAILED");
    $finish;
  end

  // ==========================================================================
  // DUT
  // ==========================================================================
  csr_state_t                         gct_csr;
  csr_bus_t                           csr_bus;
  sfence_t                            sfence;
  logic                               sfence_done;
  tlb_req_t  [NUM_LS_PIPES-1:0]       req;
  tlb_resp_t [NUM_LS_PIPES-1:0]       resp;
  logic                               fill;
  itlb_req_t                          itlb_req;
  itlb_fill_t                         itlb_fill;
  walk_req_t                          walk_req;
  logic                               walk_ready;
  walk_resp_t                         walk_resp;
  recycle_t [NUM_LS_PIPES-1:0]        recycle;
  logic     [NUM_LS_PIPES-1:0]        reject;
  wb_t      [NUM_LS_PIPES-1:0]        wb;
  finish_t  [NUM_LS_PIPES-1:0]        finish;
  dc_req_a0_t    [NUM_LS_PIPES-1:0]   dcu_req;
  dc_tag_a2_t    [NUM_LS_PIPES-1:0]   dcu_tag;
  dc_resp_a2_t   [NUM_LS_PIPES-1:0]   dcu_resp;
  dc_miss_req_t  [NUM_LS_PIPES-1:0]   dcu_miss_req;
  dc_miss_resp_t [NUM_LS_PIPES-1:0]   dcu_miss_resp;
  line_event_t                        dcu_event;
  drain_t                             drain;
  logic                               drain_ready;
  own_req_t                           own;
  logic                               own_ready;

  // The LSU runs no program op; the testbench drives the MMU's load pipes
  enc_lsu u_lsu (
    .clk_i                  (clk),
    .rst_ni                 (rst_n),
    .gct_csr_i              (gct_csr),
    .gct_flush_i            ('0),
    .fxu_redirect_i         ('0),
    .gct_head_i             ('0),
    .gct_complete_i         ('0),
    .idu_dispatch_i         ('0),
    .map_rename_i           ('0),
    .lsu_idu_lq_free_o      (),
    .lsu_idu_sq_free_o      (),
    .lsu_map_lq_tail_o      (),
    .lsu_map_sq_tail_o      (),
    .isu_ls_issue_i         ('0),
    .isu_ls_kill_i          ('0),
    .fxu_lsu_base_i         ('0),
    .fxu_lsu_std_i          ('0),
    .fpu_lsu_std_i          ('0),
    .lsu_isu_recycle_o      (recycle),
    .lsu_isu_reject_o       (reject),
    .lsu_wb_o               (wb),
    .lsu_gct_finish_o       (finish),
    .lsu_gct_order_o        (),
    .lsu_gct_sq_empty_o     (),
    .lsu_gct_side_effect_o  (),
    .lsu_mmu_req_o          (),
    .mmu_lsu_resp_i         ('0),
    .mmu_lsu_fill_i         (1'b0),
    .mmu_lsu_walk_req_i     (walk_req),
    .lsu_mmu_walk_ready_o   (walk_ready),
    .lsu_mmu_walk_resp_o    (walk_resp),
    .lsu_dcu_req_o          (dcu_req),
    .lsu_dcu_tag_o          (dcu_tag),
    .dcu_lsu_resp_i         (dcu_resp),
    .lsu_dcu_miss_o         (dcu_miss_req),
    .dcu_lsu_miss_i         (dcu_miss_resp),
    .dcu_lsu_event_i        (dcu_event),
    .lsu_dcu_drain_o        (drain),
    .dcu_lsu_drain_ready_i  (drain_ready),
    .lsu_dcu_own_o          (own),
    .dcu_lsu_own_ready_i    (own_ready),
    .lsu_dcu_io_o           (),
    .dcu_lsu_io_ready_i     (1'b0),
    .dcu_lsu_io_resp_i      ('0),
    .lsu_dcu_atomic_o       (),
    .dcu_lsu_atomic_ready_i (1'b0),
    .dcu_lsu_atomic_resp_i  ('0)
  );

  // The behavioural D-cache is chosen by a define in the file list
`ifdef MMU_LSU_MODEL_DCACHE
  lsu_dcache_model u_dcache (
`else
  lsu_dcu_system u_dcache (
`endif
    .clk_i                  (clk),
    .rst_ni                 (rst_n),
    .lsu_dcu_req_i          (dcu_req),
    .lsu_dcu_tag_i          (dcu_tag),
    .dcu_lsu_resp_o         (dcu_resp),
    .lsu_dcu_miss_i         (dcu_miss_req),
    .dcu_lsu_miss_o         (dcu_miss_resp),
    .dcu_lsu_event_o        (dcu_event),
    .lsu_dcu_drain_i        (drain),
    .dcu_lsu_drain_ready_o  (drain_ready),
    .lsu_dcu_own_i          (own),
    .dcu_lsu_own_ready_o    (own_ready)
  );

  enc_mmu u_mmu (
    .clk_i                  (clk),
    .rst_ni                 (rst_n),
    .gct_csr_i              (gct_csr),
    .gct_flush_i            ('0),
    .gct_mmu_csr_i          (csr_bus),
    .mmu_gct_csr_rdata_o    (),
    .gct_mmu_sfence_i       (sfence),
    .mmu_gct_sfence_done_o  (sfence_done),
    .mmu_ifu_sfence_o       (),
    .lsu_mmu_req_i          (req),
    .mmu_lsu_resp_o         (resp),
    .mmu_lsu_fill_o         (fill),
    .mmu_lsu_walk_req_o     (walk_req),
    .lsu_mmu_walk_ready_i   (walk_ready),
    .lsu_mmu_walk_resp_i    (walk_resp),
    .ifu_mmu_itlb_req_i     (itlb_req),
    .mmu_ifu_itlb_fill_o    (itlb_fill),
    .ifu_mmu_pmp_i          ('0),
    .mmu_ifu_pmp_fault_o    ()
  );

  // A PTE read never reaches the program side of the LSU
  always @(negedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_LS_PIPES; p++) begin
        if (wb[p].valid || finish[p].valid || reject[p] || (recycle[p].valid && recycle[p].dst_valid)) begin
          errors++;
          $error("pipe %0d: a PTE read showed on the program side", p);
        end
      end
    end
  end

  // ==========================================================================
  // PAGE TABLES IN THE AXI MEMORY
  // ==========================================================================
  localparam longint unsigned TABLE_BASE = 64'h8040_0000;
  localparam longint unsigned LEAF_FLAGS = 64'hcf;   // V R W X A D

  longint unsigned next_table;

`ifdef MMU_LSU_MODEL_DCACHE
  `define MMU_LSU_MEMORY u_dcache
`else
  `define MMU_LSU_MEMORY u_dcache.u_memory
`endif

  function automatic void write_dword(longint unsigned addr, longint unsigned value);
    for (int k = 0; k < 8; k++) begin
      `MMU_LSU_MEMORY.mem[addr + k] = byte'(value >> (8 * k));
    end
  endfunction

  function automatic longint unsigned read_dword(longint unsigned addr);
    longint unsigned value;
    value = 0;
    for (int k = 0; k < 8; k++) begin
      value |= longint'(`MMU_LSU_MEMORY.read_byte(addr + k)) << (8 * k);
    end
    return value;
  endfunction

  // A PTE read whose fill failed ends the walk with an access fault
  int error_faults;

  function automatic longint unsigned new_table();
    longint unsigned t;
    t          = next_table;
    next_table = next_table + 4096;
    for (int i = 0; i < 512; i++) begin
      write_dword(t + 8 * i, 0);
    end
    return t;
  endfunction

  function automatic int unsigned vpn_part(longint unsigned va, int level);
    return int'((va >> (12 + 9 * level)) & 64'h1ff);
  endfunction

  function automatic void map(longint unsigned root, longint unsigned va, longint unsigned pa,
                              int level, longint unsigned flags);
    longint unsigned table_pa;
    table_pa = root;
    for (int l = 2; l > level; l--) begin
      longint unsigned a;
      longint unsigned pte;
      a   = table_pa + 8 * vpn_part(va, l);
      pte = read_dword(a);
      if (!pte[0] || (pte & 64'he) != 0) begin
        pte = ((new_table() >> 12) << 10) | 64'h1;
        write_dword(a, pte);
      end
      table_pa = ((pte >> 10) & ((64'd1 << 44) - 1)) << 12;
    end
    write_dword(table_pa + 8 * vpn_part(va, level), ((pa >> 12) << 10) | flags);
  endfunction

  // Sv39 walk of the memory: the physical address, or -1 for a page fault
  function automatic longint ref_walk(longint unsigned root, longint unsigned va);
    longint unsigned table_pa;
    table_pa = root;
    for (int level = 2; level >= 0; level--) begin
      longint unsigned pte;
      longint unsigned ppn;
      pte = read_dword(table_pa + 8 * vpn_part(va, level));
      ppn = (pte >> 10) & ((64'd1 << 44) - 1);
      if (!pte[0] || (!pte[1] && pte[2]) || (pte >> 54) != 0) begin
        return -1;
      end
      if (pte[1] || pte[3]) begin
        if (!pte[6] || (ppn & ((64'd1 << (9 * level)) - 1)) != 0) begin
          return -1;
        end
        return (ppn << 12) | (va & ((64'd1 << (12 + 9 * level)) - 1));
      end
      if (level == 0) begin
        return -1;
      end
      table_pa = ppn << 12;
    end
    return -1;
  endfunction

  // ==========================================================================
  // DRIVERS
  // ==========================================================================
  longint unsigned root;

  task automatic csr_write(int csr, longint unsigned value);
    @(posedge clk);
    csr_bus.we    <= 1'b1;
    csr_bus.addr  <= 12'(csr);
    csr_bus.wdata <= value;
    @(posedge clk);
    csr_bus.we    <= 1'b0;
  endtask

  task automatic check_fetch(longint unsigned va);
    int     waited;
    longint want;
    @(posedge clk);
    itlb_req.valid <= 1'b1;
    itlb_req.vaddr <= va;
    waited = 0;
    @(negedge clk);
    while (!itlb_fill.valid && (waited < 20000)) begin
      @(negedge clk);
      waited++;
    end
    want = ref_walk(root, va);
    checks++;
    if (!itlb_fill.valid) begin
      errors++;
      $error("no ITLB fill for %016h", va);
    end else if (FILL_ERRORS && itlb_fill.exc.valid && (itlb_fill.exc.cause == EXC_INSTR_ACCESS)) begin
      error_faults++;
    end else if ((want < 0) != itlb_fill.exc.valid
                 || ((want >= 0) && (longint'(itlb_fill.ppn) != (want >>> 12)))) begin
      errors++;
      $error("ITLB fill for %016h: exc %0d ppn %09h, expected %0d", va, itlb_fill.exc.valid,
             itlb_fill.ppn, want);
    end
    @(posedge clk);
    itlb_req <= '0;
  endtask

  task automatic check_load(int pipe, longint unsigned va);
    tlb_resp_t answer;
    longint    want;
    int        tries;
    tries = 0;
    do begin
      @(posedge clk);
      req[pipe].valid <= 1'b1;
      req[pipe].vaddr <= va;
      req[pipe].size  <= SIZE_D;
      req[pipe].ctx   <= '{virt: 1'b0, priv: gct_csr.ls_priv, hlvx: 1'b0};
      @(posedge clk);
      req[pipe] <= '0;
      @(posedge clk);
      @(negedge clk);
      answer = resp[pipe];
      if (answer.miss) begin
        int waited;
        waited = 0;
        while (!fill && (waited < 20000)) begin
          @(negedge clk);
          waited++;
        end
      end
      tries++;
    end while (answer.miss && (tries < 6));
    want = ref_walk(root, va);
    checks++;
    if (FILL_ERRORS && answer.exc.valid && (answer.exc.cause == EXC_LOAD_ACCESS)) begin
      error_faults++;
    end else if (answer.miss || ((want < 0) != answer.exc.valid)
        || ((want >= 0) && (answer.paddr != want[PADDR_W-1:0]))) begin
      errors++;
      $error("pipe %0d va %016h: miss %0d exc %0d pa %012h, expected %0d", pipe, va, answer.miss,
             answer.exc.valid, answer.paddr, want);
    end
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    longint unsigned vas[$];

    errors     = 0;
    checks     = 0;
    cycle      = 0;
    rst_n      = 1'b0;
    gct_csr    = '0;
    gct_csr.priv    = PRIV_M;
    gct_csr.ls_priv = PRIV_M;
    csr_bus    = '0;
    sfence     = '0;
    req        = '0;
    itlb_req   = '0;
    next_table = TABLE_BASE;
    error_faults = 0;
`ifdef MMU_LSU_MODEL_DCACHE
    u_dcache.err_rate = FILL_ERRORS ? 10 : 0;
`endif
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (100) @(posedge clk);

    // Every address open to S mode
    csr_write('h3b0, 64'h3f_ffff_ffff_ffff);
    csr_write('h3a0, 64'h1f);

    root = new_table();
    for (int k = 0; k < 24; k++) begin
      longint unsigned va;
      int              level;
      level = ($urandom % 5 == 0) ? 1 : 0;
      va    = ({$urandom, $urandom} & 64'h3f_ffff_f000) & ~((64'd1 << (12 + 9 * level)) - 1);
      map(root, va, (64'h9000_0000 + (longint'($urandom % 64) << 21)), level,
          ($urandom % 8 == 0) ? 64'h0f : LEAF_FLAGS);
      vas.push_back(va);
    end

    gct_csr.satp_mode = SATP_MODE_SV39;
    gct_csr.satp_ppn  = SATP_PPN_W'(root >> 12);
    gct_csr.satp_asid = 16'd5;
    gct_csr.priv      = PRIV_S;
    gct_csr.ls_priv   = PRIV_S;

    // Fetch misses and loads on both pipes, some of them at once
    for (int k = 0; k < 60; k++) begin
      longint unsigned va;
      va = vas[$urandom % vas.size()] + ($urandom % 4096 & ~64'h7);
      case ($urandom % 4)
        0: check_fetch(va);
        1: fork
          check_load(0, va);
          check_load(1, vas[$urandom % vas.size()]);
        join
        2: fork
          check_load(1, va);
          check_fetch(vas[$urandom % vas.size()] + 64'h10);
        join
        default: check_load(k % 2, va);
      endcase
      if ($urandom % 10 == 0) begin
        @(posedge clk);
        sfence.valid <= 1'b1;
        @(posedge clk);
        sfence <= '0;
        wait (sfence_done);
      end
    end

    $display("tb: %0d checks, %0d errors, %0d line fills, %0d access faults from failed fills",
             checks, errors, u_dcache.fills, error_faults);
    if (FILL_ERRORS && (error_faults == 0)) begin
      errors++;
      $error("no fill ended in an error");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

// Address fence of a 512 GiB Sv48 page held as 1 GiB pieces.
module tb_mmu_piece;

  import enc_pkg::*;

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
  logic                         walk_ready;
  walk_resp_t                   walk_resp;
  itlb_req_t                    itlb_req;
  itlb_fill_t                   itlb_fill;
  pmp_req_t                     fetch_pmp;
  logic [FETCH_GRANULES-1:0]    fetch_fault;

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
    .lsu_mmu_walk_ready_i (walk_ready),
    .lsu_mmu_walk_resp_i  (walk_resp),
    .ifu_mmu_itlb_req_i   (itlb_req),
    .mmu_ifu_itlb_fill_o  (itlb_fill),
    .ifu_mmu_pmp_i        (fetch_pmp),
    .mmu_ifu_pmp_fault_o  (fetch_fault)
  );

  // ==========================================================================
  // PAGE TABLES AND PTE READS
  // ==========================================================================
  localparam longint unsigned ROOT = 64'h8010_0000;
  localparam longint unsigned LEVEL2 = 64'h8010_1000;
  localparam longint unsigned PTE_LEAF = 64'hcf;  // V, R, W, X, A, D
  localparam longint unsigned PAGE_BASE = 64'h0000_0080_0000_0000;
  localparam longint unsigned PAGE_PA = 64'h0000_0000_0000_0000;

  longint unsigned mem[longint unsigned];

  function automatic longint unsigned pte_of(longint unsigned pa, longint unsigned flags);
    return ((pa >> 12) << 10) | flags;
  endfunction

  // A read is answered two cycles after it is taken
  logic            pending;
  logic            pending_id;
  longint unsigned pending_addr;
  int              pending_wait;

  always @(posedge clk) begin
    walk_resp <= '0;
    if (pending && (pending_wait == 0)) begin
      walk_resp.valid <= 1'b1;
      walk_resp.id    <= pending_id;
      walk_resp.data  <= mem.exists(pending_addr) ? mem[pending_addr] : 64'h0;
      pending         <= 1'b0;
    end else if (pending) begin
      pending_wait <= pending_wait - 1;
    end
    if (walk_req.valid && walk_ready) begin
      pending      <= 1'b1;
      pending_id   <= walk_req.id;
      pending_addr <= 64'(walk_req.paddr);
      pending_wait <= 2;
    end
  end

  assign walk_ready = !pending;

  // ==========================================================================
  // DRIVERS
  // ==========================================================================
  task automatic lookup(longint unsigned va, output tlb_resp_t answer);
    @(posedge clk);
    req[0].valid <= 1'b1;
    req[0].vaddr <= va;
    req[0].size  <= SIZE_D;
    @(posedge clk);
    req[0] <= '0;
    @(posedge clk);
    @(negedge clk);
    answer = resp[0];
  endtask

  task automatic wait_fill();
    int waited;
    waited = 0;
    while (!fill && (waited < 1000)) begin
      @(negedge clk);
      waited++;
    end
    if (!fill) begin
      errors++;
      $error("no fill after a miss");
    end
  endtask

  // Translates va, walking once if it must, and checks the address
  task automatic touch(longint unsigned va);
    tlb_resp_t answer;
    lookup(va, answer);
    if (answer.miss) begin
      wait_fill();
      lookup(va, answer);
    end
    checks++;
    if (answer.miss || answer.exc.valid || (answer.paddr != 48'(va - PAGE_BASE + PAGE_PA))) begin
      errors++;
      $error("va %016h: miss %0d exc %0d pa %012h", va, answer.miss, answer.exc.valid,
             answer.paddr);
    end
  endtask

  task automatic expect_miss(longint unsigned va, bit want_miss, string what);
    tlb_resp_t answer;
    lookup(va, answer);
    checks++;
    if (answer.miss != want_miss) begin
      errors++;
      $error("%s: va %016h miss %0d, expected %0d", what, va, answer.miss, want_miss);
    end
    if (answer.miss) begin
      wait_fill();
    end
  endtask

  task automatic fence_at(longint unsigned va);
    int waited;
    @(posedge clk);
    sfence.valid    <= 1'b1;
    sfence.kind     <= SFENCE_HOST;
    sfence.has_addr <= 1'b1;
    sfence.vaddr    <= va;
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

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    errors          = 0;
    checks          = 0;
    rst_n           = 1'b0;
    gct_csr         = '0;
    gct_csr.priv    = PRIV_S;
    gct_csr.ls_priv = PRIV_S;
    gct_flush       = '0;
    csr_bus         = '0;
    sfence          = '0;
    req             = '0;
    itlb_req        = '0;
    fetch_pmp       = '0;
    pending         = 1'b0;

    // Level-3 leaf at VA 0x80_0000_0000, and a 4 KiB page in another table
    mem[ROOT + 8 * 1] = pte_of(PAGE_PA, PTE_LEAF);
    mem[ROOT + 8 * 0] = pte_of(LEVEL2, 64'h01);

    gct_csr.satp_mode = SATP_MODE_SV48;
    gct_csr.satp_ppn  = SATP_PPN_W'(ROOT >> 12);
    gct_csr.satp_asid = ASID_W'(5);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // PMP entry 0 opens every address to S mode
    @(posedge clk);
    csr_bus.we    <= 1'b1;
    csr_bus.addr  <= CSR_PMPADDR0;
    csr_bus.wdata <= 64'h3f_ffff_ffff_ffff;
    @(posedge clk);
    csr_bus.addr  <= CSR_PMPCFG0;
    csr_bus.wdata <= 64'h1f;
    @(posedge clk);
    csr_bus.we <= 1'b0;

    // Two pieces, neither at the page base
    touch(PAGE_BASE + 64'h0_4000_1000);
    touch(PAGE_BASE + 64'h5_c000_2000);
    expect_miss(PAGE_BASE + 64'h0_4000_1000, 1'b0, "first piece cached");
    expect_miss(PAGE_BASE + 64'h5_c000_2000, 1'b0, "second piece cached");

    // A fence at the base names neither piece's gigapage
    fence_at(PAGE_BASE);
    expect_miss(PAGE_BASE + 64'h0_4000_1000, 1'b1, "first piece after the fence at the base");
    expect_miss(PAGE_BASE + 64'h5_c000_2000, 1'b1, "second piece after the fence at the base");

    // The same through the ITLB fence
    checks++;
    if (!ifu_sfence.has_addr || (ifu_sfence.vaddr != PAGE_BASE)) begin
      errors++;
      $error("fence not passed to the ITLB");
    end

    $display("tb: %0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

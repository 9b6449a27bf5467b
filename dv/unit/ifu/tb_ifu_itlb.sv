// Testbench of the ITLB: lookup, miss requests, fills, recorded faults and fences.
module tb_ifu_itlb;

  import enc_pkg::*;

  logic clk;
  logic rst_n;
  int   errors;
  int   checks;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // DUT
  // ==========================================================================
  csr_state_t        csr;
  vaddr_t            pc;
  logic              translate;
  logic              known;
  logic [PPN_W-1:0]  ppn;
  logic              fault;
  exc_cause_e        cause;
  logic              want;
  logic              clear;
  itlb_req_t         req;
  itlb_fill_t        fill;
  sfence_t           sfence;

  enc_ifu_itlb dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .gct_csr_i           (csr),
    .pc_i                (pc),
    .translate_o         (translate),
    .known_o             (known),
    .ppn_o               (ppn),
    .fault_o             (fault),
    .no_exec_o           (),
    .cause_o             (cause),
    .want_i              (want),
    .clear_i             (clear),
    .ifu_mmu_itlb_req_o  (req),
    .mmu_ifu_itlb_fill_i (fill),
    .mmu_ifu_sfence_i    (sfence)
  );

  // ==========================================================================
  // DRIVERS
  // ==========================================================================
  task automatic expect_lookup(vaddr_t va, bit want_known, bit want_fault, longint unsigned want_ppn,
                               string what);
    @(negedge clk);
    pc   = va;
    want = 1'b1;
    #1;
    checks++;
    if ((known != want_known) || (known && (fault != want_fault))
        || (known && !fault && (ppn != PPN_W'(want_ppn)))
        || (req.valid != !want_known) || (!known && (req.vaddr != va))) begin
      errors++;
      $error("%s: va %016h known %0d fault %0d ppn %09h req %0d, expected known %0d fault %0d ppn %09h",
             what, va, known, fault, ppn, req.valid, want_known, want_fault, want_ppn);
    end
    want = 1'b0;
  endtask

  task automatic give(vaddr_t va, longint unsigned pa, page_size_e size, bit x, bit u, bit g,
                      int asid, exc_cause_e exc_cause, bit exc);
    @(negedge clk);
    fill           = '0;
    fill.valid     = 1'b1;
    fill.vaddr     = va;
    fill.ppn       = PPN_W'(pa >> 12);
    fill.size      = size;
    fill.r         = 1'b1;
    fill.x         = x;
    fill.u         = u;
    fill.g         = g;
    fill.asid      = ASID_W'(asid);
    fill.exc.valid = exc;
    fill.exc.cause = exc_cause;
    @(negedge clk);
    fill = '0;
  endtask

  task automatic fence(bit has_addr, vaddr_t va, bit has_asid, int asid);
    @(negedge clk);
    sfence          = '0;
    sfence.valid    = 1'b1;
    sfence.has_addr = has_addr;
    sfence.vaddr    = va;
    sfence.has_asid = has_asid;
    sfence.asid     = ASID_W'(asid);
    @(negedge clk);
    sfence = '0;
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    errors = 0;
    checks = 0;
    rst_n  = 1'b0;
    csr    = '0;
    csr.priv = PRIV_M;
    pc     = '0;
    want   = 1'b0;
    clear  = 1'b0;
    fill   = '0;
    sfence = '0;
    repeat (2) @(posedge clk);
    rst_n = 1'b1;

    // No translation in M mode or Bare
    expect_lookup(64'h8000_1234, 1, 0, 64'h80001, "M mode");
    csr.priv = PRIV_S;
    expect_lookup(64'h8000_5234, 1, 0, 64'h80005, "Bare");

    // Sv39, ASID 7
    csr.satp_mode = SATP_MODE_SV39;
    csr.satp_asid = 16'd7;
    expect_lookup(64'h0000_0000_1000_0040, 0, 0, 0, "empty ITLB");
    @(negedge clk);
    pc   = 64'h0000_0000_1000_0040;
    want = 1'b0;
    #1;
    checks++;
    if (req.valid) begin
      errors++;
      $error("request without want");
    end
    give(64'h0000_0000_1000_0040, 64'h8800_0000, PAGE_4K, 1, 0, 0, 7, EXC_INSTR_PAGE, 0);
    expect_lookup(64'h0000_0000_1000_0ff0, 1, 0, 64'h88000, "4 KiB hit");
    expect_lookup(64'h0000_0040_0000_0000, 1, 1, 0, "not canonical");

    // Permission: U page from S, S page from U, no X
    give(64'h0000_0000_1000_1000, 64'h8800_1000, PAGE_4K, 1, 1, 0, 7, EXC_INSTR_PAGE, 0);
    give(64'h0000_0000_1000_2000, 64'h8800_2000, PAGE_4K, 0, 0, 0, 7, EXC_INSTR_PAGE, 0);
    expect_lookup(64'h0000_0000_1000_1000, 1, 1, 0, "U page from S");
    expect_lookup(64'h0000_0000_1000_2000, 1, 1, 0, "page without X");
    csr.priv = PRIV_U;
    expect_lookup(64'h0000_0000_1000_1000, 1, 0, 64'h88001, "U page from U");
    expect_lookup(64'h0000_0000_1000_0000, 1, 1, 0, "S page from U");
    csr.priv = PRIV_S;

    // Superpages
    give(64'h0000_0000_4020_0000, 64'h9000_0000, PAGE_2M, 1, 0, 0, 7, EXC_INSTR_PAGE, 0);
    expect_lookup(64'h0000_0000_4031_2340, 1, 0, 64'h90112, "2 MiB page");
    give(64'h0000_0000_c000_0000, 64'h1_0000_0000, PAGE_1G, 1, 0, 1, 7, EXC_INSTR_PAGE, 0);
    expect_lookup(64'h0000_0000_c123_4560, 1, 0, 64'h101234, "1 GiB global page");

    // Another ASID: the global page only
    csr.satp_asid = 16'd8;
    expect_lookup(64'h0000_0000_1000_0000, 0, 0, 0, "other ASID");
    expect_lookup(64'h0000_0000_c000_0000, 1, 0, 64'h100000, "global in another ASID");
    csr.satp_asid = 16'd7;

    // A fault from the walk is kept until a restart
    give(64'h0000_0000_2000_0000, 0, PAGE_4K, 0, 0, 0, 7, EXC_INSTR_ACCESS, 1);
    expect_lookup(64'h0000_0000_2000_0010, 1, 1, 0, "recorded fault");
    checks++;
    if (cause != EXC_INSTR_ACCESS) begin
      errors++;
      $error("recorded fault cause %0d", cause);
    end
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    expect_lookup(64'h0000_0000_2000_0010, 0, 0, 0, "fault after restart");

    // Fences: ASID only keeps global entries
    fence(0, 0, 1, 7);
    expect_lookup(64'h0000_0000_1000_0000, 0, 0, 0, "ASID fence");
    expect_lookup(64'h0000_0000_4020_0000, 0, 0, 0, "ASID fence superpage");
    expect_lookup(64'h0000_0000_c000_0000, 1, 0, 64'h100000, "ASID fence global");
    fence(1, 64'h0000_0000_c7ff_f000, 0, 0);
    expect_lookup(64'h0000_0000_c000_0000, 0, 0, 0, "address fence in a 1 GiB page");

    // Pieces of a 512 GiB page (Sv48)
    csr.satp_mode = SATP_MODE_SV48;
    give(64'h0000_0080_4000_0000, 64'h0000_4000_0000, PAGE_512G, 1, 0, 0, 7, EXC_INSTR_PAGE, 0);
    give(64'h0000_00ff_8000_0000, 64'h007f_8000_0000, PAGE_512G, 1, 0, 0, 7, EXC_INSTR_PAGE, 0);
    give(64'h0000_0000_1000_0000, 64'h8800_0000, PAGE_4K, 1, 0, 0, 7, EXC_INSTR_PAGE, 0);
    expect_lookup(64'h0000_00ff_8000_1000, 1, 0, 64'h7f80001, "second piece");
    fence(1, 64'h0000_0080_4000_0000, 1, 7);
    expect_lookup(64'h0000_00ff_8000_1000, 0, 0, 0, "other piece after an address fence");
    expect_lookup(64'h0000_0000_1000_0000, 1, 0, 64'h88000, "other page after an address fence");

    // Full fence, then replacement after 32 fills
    fence(0, 0, 0, 0);
    expect_lookup(64'h0000_0000_1000_0000, 0, 0, 0, "full fence");
    for (int i = 0; i < 33; i++) begin
      give(64'h0000_0000_3000_0000 + 64'(i) * 4096, 64'h8000_0000 + 64'(i) * 4096, PAGE_4K, 1, 0, 0,
           7, EXC_INSTR_PAGE, 0);
    end
    expect_lookup(64'h0000_0000_3000_0000, 0, 0, 0, "first entry replaced");
    expect_lookup(64'h0000_0000_3002_0000, 1, 0, 64'h80020, "last fill");

    $display("tb: %0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

// Fetch blocks in the last page of the address space, whose ends wrap to zero.
module tb_bpu_wrap;

  import enc_pkg::*;

  localparam int unsigned WALK_CYCLES = 1024;
  localparam int unsigned WATCHDOG = 20000;
  localparam logic [63:0] BOOT_ADDR = 64'h8000_0040;
  localparam logic [63:0] TARGET = 64'hFFFF_FFFF_FFFF_F000;  // the BTB keeps the low target bits

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic          clk;
  logic          rst_n;
  flush_t        gct_flush;
  redirect_t     fxu_redirect;
  idu_redirect_t idu_redirect;
  bp_train_t     train;
  ftq_entry_t    ftq;
  logic          ftq_valid;
  logic          ftq_ready;
  prefetch_t     prefetch;

  enc_bpu u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .boot_addr_i        (BOOT_ADDR),
      .gct_flush_i        (gct_flush),
      .fxu_redirect_i     (fxu_redirect),
      .idu_redirect_i     (idu_redirect),
      .isu_bpu_train_i    (train),
      .bpu_ifu_ftq_o      (ftq),
      .bpu_ifu_ftq_valid_o(ftq_valid),
      .ifu_bpu_ftq_ready_i(ftq_ready),
      .bpu_ifu_prefetch_o (prefetch)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // CHECKS
  // ==========================================================================
  int          errors;
  int          entries;
  int          wraps;
  int          taken_wraps;
  logic [63:0] expect_pc;

  function automatic logic [63:0] block_end(logic [63:0] pc);
    return {pc[63:5], 5'b0} + 64'd32;
  endfunction

  // An entry must continue the chain and cover one block, or end at its
  // taken branch, with every address taken modulo 2^64
  task automatic check_entry(ftq_entry_t entry, logic want_taken, logic [63:0] want_br_pc,
                             logic want_rvc);
    logic [63:0] want_end;
    entries++;
    if (want_taken) begin
      want_end = want_br_pc + (want_rvc ? 64'd2 : 64'd4);
    end else begin
      want_end = block_end(entry.start_pc);
    end
    if ((entry.start_pc != expect_pc) || (entry.taken != want_taken) || (entry.end_pc != want_end)
        || (want_taken && ((entry.br_pc != want_br_pc) || (entry.target != TARGET)))) begin
      errors++;
      $error("entry %h..%h taken %0b branch %h target %h, expected start %h end %h taken %0b",
             entry.start_pc, entry.end_pc, entry.taken, entry.br_pc, entry.target, expect_pc,
             want_end, want_taken);
    end
    if (entry.end_pc < entry.start_pc) begin
      wraps++;
      if (entry.taken) begin
        taken_wraps++;
      end
    end
    expect_pc = entry.taken ? entry.target : entry.end_pc;
  endtask

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  task automatic clear_inputs();
    gct_flush    = '0;
    fxu_redirect = '0;
    idu_redirect = '0;
    train        = '0;
  endtask

  task automatic flush_to(logic [63:0] pc);
    @(negedge clk);
    gct_flush.valid = 1'b1;
    gct_flush.pc    = pc;
    expect_pc       = pc;
    @(negedge clk);
    clear_inputs();
  endtask

  // The next entry, or an error after a bound
  task automatic next_entry(output ftq_entry_t entry);
    int waited;
    waited = 0;
    ftq_ready = 1'b1;
    @(posedge clk);
    while (!ftq_valid && (waited < 50)) begin
      @(posedge clk);
      waited++;
    end
    entry = ftq;
    if (!ftq_valid) begin
      errors++;
      $error("no FTQ entry after a redirect to %h", expect_pc);
    end
    #1;
  endtask

  // Not-taken blocks from pc across the wrap
  task automatic run_sequential(logic [63:0] pc, int count);
    ftq_entry_t entry;
    flush_to(pc);
    for (int i = 0; i < count; i++) begin
      next_entry(entry);
      check_entry(entry, 1'b0, '0, 1'b0);
    end
    @(negedge clk);
    ftq_ready = 1'b0;
  endtask

  // A JAL found at decode is installed in the BTB, and fetch restarts at its target
  task automatic install_jal(logic [63:0] br_pc, logic rvc);
    @(negedge clk);
    idu_redirect.valid   = 1'b1;
    idu_redirect.pc      = TARGET;
    idu_redirect.br_pc   = br_pc;
    idu_redirect.br_kind = BRK_JAL;
    idu_redirect.taken   = 1'b1;
    idu_redirect.rvc     = rvc;
    @(negedge clk);
    clear_inputs();
    ftq_ready = 1'b1;
    repeat (40) @(negedge clk);
    ftq_ready = 1'b0;
  endtask

  // The block from start holds the installed JAL
  task automatic run_taken(logic [63:0] start, logic [63:0] br_pc, logic rvc);
    ftq_entry_t entry;
    flush_to(start);
    next_entry(entry);
    check_entry(entry, 1'b1, br_pc, rvc);
    @(negedge clk);
    ftq_ready = 1'b0;
  endtask

  initial begin
    errors      = 0;
    entries     = 0;
    wraps       = 0;
    taken_wraps = 0;
    expect_pc   = BOOT_ADDR;
    clear_inputs();
    ftq_ready = 1'b0;
    rst_n     = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (WALK_CYCLES + 10) @(negedge clk);

    // Jumps to the last bytes of the space, as JALR to -2 and the like
    run_sequential(64'hFFFF_FFFF_FFFF_FFFE, 3);
    run_sequential(64'hFFFF_FFFF_FFFF_FFFC, 3);
    run_sequential(64'hFFFF_FFFF_FFFF_FFF0, 3);
    run_sequential(64'hFFFF_FFFF_FFFF_FFE0, 3);
    run_sequential(64'hFFFF_FFFF_FFFF_FFDE, 3);
    run_sequential(64'hFFFF_FFFF_FFFF_FFC0, 4);

    // Taken branches whose end wraps, and one that ends past its block
    install_jal(64'hFFFF_FFFF_FFFF_FFFC, 1'b0);
    run_taken(64'hFFFF_FFFF_FFFF_FFE0, 64'hFFFF_FFFF_FFFF_FFFC, 1'b0);
    run_taken(64'hFFFF_FFFF_FFFF_FFF8, 64'hFFFF_FFFF_FFFF_FFFC, 1'b0);
    install_jal(64'hFFFF_FFFF_FFFF_FFDE, 1'b0);
    run_taken(64'hFFFF_FFFF_FFFF_FFC0, 64'hFFFF_FFFF_FFFF_FFDE, 1'b0);

    repeat (10) @(negedge clk);
    $display("tb_bpu_wrap: %0d entries, %0d ending at 2^64 (%0d taken), %0d errors", entries,
             wraps, taken_wraps, errors);
    if ((errors == 0) && (wraps >= 6) && (taken_wraps >= 2)) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED");
    $error("watchdog");
    $finish;
  end

endmodule

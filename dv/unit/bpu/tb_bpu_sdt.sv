// SDT updates back to back while the BPU searches every cycle, against the SDT update queue bound.
module tb_bpu_sdt;

  import enc_pkg::*;
  import enc_bpu_pkg::*;

  // ==========================================================================
  // SETTINGS
  // ==========================================================================
  localparam vaddr_t BOOT_ADDR = 64'h8000_0000;
  localparam vaddr_t REGION = 64'h9000_0000;  // trained branches, pc[14] clear
  localparam vaddr_t ALIAS = 64'h4000;  // another BTB set, the same SDT row
  localparam int unsigned INSTALLS = 64;
  localparam int unsigned FLIPPERS = 16;
  localparam int unsigned BRANCHES = INSTALLS + FLIPPERS + 32;
  localparam int unsigned FLIPS = 6;
  localparam int unsigned BURST = 4;  // trains back to back, the depth of the update queue
  localparam int unsigned SETTLE = 16;
  localparam int unsigned WALK_LIMIT = 1100;
  localparam int unsigned STRESS_CYCLES = 20000;
  localparam int unsigned WATCHDOG = 40000;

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
  // BRANCHES AND SDT MODEL
  // ==========================================================================
  // Conditional 4-byte branches, one to a block, in blocks of their own SDT
  // row and BTB set. The slot moves along the row so every column is used.
  typedef struct {
    vaddr_t     pc;
    logic       known;
    logic [1:0] ctr;
  } branch_t;

  branch_t              branches  [BRANCHES];
  logic [SDT_ROW_W-1:0] sdt_model [SDT_ROWS];

  function automatic vaddr_t branch_pc(int index);
    return REGION + vaddr_t'(index * 64) + vaddr_t'(2 * (index % 16));
  endfunction

  // ==========================================================================
  // ENTRIES
  // ==========================================================================
  int     cycle;
  int     errors;
  int     entries;
  int     rows_checked;
  logic   probe_armed;
  vaddr_t probe_pc;
  logic   probe_seen;
  logic [SDT_ROW_W-1:0] probe_bits;

  always @(posedge clk) begin
    cycle++;
    if (rst_n && ftq_valid && ftq_ready) begin
      entries++;
      if (probe_armed && !probe_seen && ftq.start_pc == probe_pc) begin
        probe_seen = 1'b1;
        probe_bits = ftq.sdt_taken;
      end
    end
  end

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  task automatic next_cycle();
    @(negedge clk);
    gct_flush    = '0;
    fxu_redirect = '0;
    idu_redirect = '0;
    train        = '0;
  endtask

  task automatic drive_train(int index, logic taken, logic hit, logic [1:0] ctr, logic mispredict);
    train.valid        = 1'b1;
    train.pc           = branches[index].pc;
    train.kind         = BRK_COND;
    train.rvc          = 1'b0;
    train.taken        = taken;
    train.target       = branches[index].pc + 64'h400;
    train.mispredict   = mispredict;
    train.meta.btb_hit = hit;
    train.meta.btb_ctr = ctr;
  endtask

  // A taken branch the BTB missed is installed at 2, which sets its bit
  task automatic install(int index);
    drive_train(index, 1'b1, 1'b0, 2'd0, 1'b1);
    branches[index].known = 1'b1;
    branches[index].ctr   = 2'd2;
    sdt_model[branches[index].pc[13:5]][branches[index].pc[4:1]] = 1'b1;
  endtask

  // A mispredict moves the counter between 2 and 1, so the bit flips each time
  task automatic flip(int index);
    logic taken;

    taken = (branches[index].ctr == 2'd1);
    drive_train(index, taken, 1'b1, branches[index].ctr, 1'b1);
    branches[index].ctr = taken ? 2'd2 : 2'd1;
    sdt_model[branches[index].pc[13:5]][branches[index].pc[4:1]] = taken;
  endtask

  task automatic settle();
    repeat (SETTLE) next_cycle();
  endtask

  // The alias block has the row of the branch but another BTB set, so no
  // bit of the row is cleared by a BTB hit and the entry shows the whole row
  task automatic check_row(int index);
    vaddr_t block;

    block       = {branches[index].pc[63:5], 5'b0} + ALIAS;
    probe_pc    = block;
    probe_seen  = 1'b0;
    probe_armed = 1'b1;
    fxu_redirect.valid  = 1'b1;
    fxu_redirect.target = block;
    repeat (4) next_cycle();
    probe_armed = 1'b0;
    rows_checked++;
    if (!probe_seen) begin
      $error("cycle %0d: no entry for %h after its redirect", cycle, block);
      errors++;
    end else if (probe_bits != sdt_model[branches[index].pc[13:5]]) begin
      $error("cycle %0d: SDT row %0d read %h, expected %h (branch %h)", cycle,
             branches[index].pc[13:5], probe_bits, sdt_model[branches[index].pc[13:5]],
             branches[index].pc);
      errors++;
    end
  endtask

  task automatic random_traffic();
    int     index;
    vaddr_t target;

    index = int'($urandom_range(0, BRANCHES - 1));
    if ($urandom_range(0, 99) < 45) begin
      drive_train(index, 1'($urandom_range(0, 1)), branches[index].known, branches[index].ctr,
                  1'($urandom_range(0, 1)));
      train.meta.sdt_taken = 1'($urandom_range(0, 1));
      if (train.taken) begin
        branches[index].known = 1'b1;
      end
    end
    if ($urandom_range(0, 99) < 4) begin
      target = {branches[index].pc[63:5], 5'b0} + (($urandom_range(0, 1) == 0) ? ALIAS : 64'h0);
      unique case ($urandom_range(0, 2))
        0: begin
          gct_flush.valid = 1'b1;
          gct_flush.pc    = target;
        end
        1: begin
          fxu_redirect.valid  = 1'b1;
          fxu_redirect.target = target;
        end
        default: begin
          idu_redirect.valid   = 1'b1;
          idu_redirect.pc      = target;
          idu_redirect.br_pc   = branches[index].pc + 64'h2000;
          idu_redirect.br_kind = BRK_JAL;
          idu_redirect.taken   = 1'b1;
        end
      endcase
    end
    ftq_ready = ($urandom_range(0, 99) < 90);
  endtask

  initial begin
    int entries_before;
    int cycle_before;

    cycle        = 0;
    errors       = 0;
    entries      = 0;
    rows_checked = 0;
    probe_armed  = 1'b0;
    probe_seen   = 1'b0;
    for (int index = 0; index < BRANCHES; index++) begin
      branches[index].pc    = branch_pc(index);
      branches[index].known = 1'b0;
      branches[index].ctr   = 2'd0;
    end
    foreach (sdt_model[row]) begin
      sdt_model[row] = '0;
    end

    // RESET AND WALK
    // The IFU side is always ready, so the FTQ never fills and B1 searches
    // in every cycle that no update takes from it
    ftq_ready = 1'b1;
    rst_n     = 1'b0;
    next_cycle();
    next_cycle();
    rst_n = 1'b1;
    while (entries == 0 && cycle < int'(WALK_LIMIT)) begin
      next_cycle();
    end
    if (entries == 0) begin
      $error("no FTQ entry %0d cycles after reset", cycle);
      errors++;
    end

    // INSTALLS
    // Bursts of installs back to back, each with its own SDT update
    entries_before = entries;
    cycle_before   = cycle;
    for (int burst = 0; burst < int'(INSTALLS / BURST); burst++) begin
      for (int offset = 0; offset < int'(BURST); offset++) begin
        install(burst * int'(BURST) + offset);
        next_cycle();
      end
      settle();
    end
    $display("installs: %0d entries in %0d cycles", entries - entries_before, cycle - cycle_before);
    for (int index = 0; index < int'(INSTALLS); index++) begin
      check_row(index);
    end

    // COUNTER FLIPS
    for (int offset = 0; offset < int'(FLIPPERS); offset++) begin
      install(INSTALLS + offset);
      next_cycle();
      if (offset % BURST == BURST - 1) begin
        settle();
      end
    end
    for (int round = 0; round < int'(FLIPS); round++) begin
      for (int offset = 0; offset < int'(FLIPPERS); offset++) begin
        flip(INSTALLS + offset);
        next_cycle();
        if (offset % BURST == BURST - 1) begin
          settle();
        end
      end
      for (int offset = 0; offset < int'(FLIPPERS); offset++) begin
        check_row(INSTALLS + offset);
      end
    end

    // RANDOM TRAFFIC
    // Trains of stale metadata, redirects of every kind and backpressure.
    // The rows are not checked, only the queue bound.
    for (int step = 0; step < int'(STRESS_CYCLES); step++) begin
      random_traffic();
      next_cycle();
    end
    ftq_ready = 1'b1;
    settle();

    // SUMMARY
    $display("SDT queue: %0d updates, %0d behind a waiting one, %0d cycles waiting under a search, full in %0d cycles, %0d dropped",
             tb_bpu_sdt_pkg::pushes, tb_bpu_sdt_pkg::behind_waiting, tb_bpu_sdt_pkg::waits,
             tb_bpu_sdt_pkg::full_cycles, tb_bpu_sdt_pkg::dropped);
    $display("rows checked %0d, entries %0d", rows_checked, entries);
    if (tb_bpu_sdt_pkg::full_cycles != 0 || tb_bpu_sdt_pkg::dropped != 0) begin
      $error("the SDT update queue filled, which the BTB slot order should prevent");
      errors++;
    end
    if (tb_bpu_sdt_pkg::behind_waiting == 0 || tb_bpu_sdt_pkg::waits == 0
        || rows_checked < int'(INSTALLS + FLIPPERS * FLIPS)) begin
      $error("coverage of the run is short");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  // ==========================================================================
  // WATCHDOG
  // ==========================================================================
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED (watchdog)");
    $finish;
  end

endmodule

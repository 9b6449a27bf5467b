// Translated prefetch: which hints reach the bus, and fills killed by SFENCE.VMA and FENCE.I.
module tb_ifu_prefetch_fence;

  import enc_pkg::*;
  import enc_ifu_pkg::*;

  // ==========================================================================
  // SETTINGS
  // ==========================================================================
  localparam int unsigned WATCHDOG = 20000;
  localparam int unsigned LATENCY = 40;
  localparam int unsigned LATENCY_LONG = 400;  // beyond the FENCE.I walk
  localparam logic [15:0] ASID = 16'd5;

  // Pages of the test, virtual and physical
  localparam logic [63:0] VA_CODE = 64'h0000_0000_0001_0000;
  localparam logic [63:0] VA_NEXT = 64'h0000_0000_0002_0000;
  localparam logic [63:0] VA_ABSENT = 64'h0000_0000_0003_0000;
  localparam logic [63:0] VA_DATA = 64'h0000_0000_0004_0000;
  localparam logic [63:0] VA_USER = 64'h0000_0000_0005_0000;
  localparam logic [63:0] VA_LOCKED = 64'h0000_0000_0006_0000;
  localparam logic [63:0] VA_DEVICE = 64'h0000_0000_0007_0000;
  localparam logic [63:0] VA_WILD = 64'h0000_0100_0000_0000;
  localparam logic [47:0] PA_CODE = 48'h0000_8001_0000;
  localparam logic [47:0] PA_NEXT = 48'h0000_8002_0000;
  localparam logic [47:0] PA_DATA = 48'h0000_8004_0000;
  localparam logic [47:0] PA_USER = 48'h0000_8005_0000;
  localparam logic [47:0] PA_LOCKED = 48'h0000_8006_0000;
  localparam logic [47:0] PA_DEVICE = 48'h0000_4000_0000;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic          clk;
  logic          rst_n;
  csr_state_t    gct_csr;
  flush_t        gct_flush;
  redirect_t     fxu_redirect;
  idu_redirect_t idu_redirect;
  ftq_entry_t    ftq;
  logic          ftq_ready;
  prefetch_t     prefetch;
  fetch_packet_t fetch;
  logic          fetch_valid;
  itlb_req_t     itlb_req;
  itlb_fill_t    itlb_fill;
  sfence_t       sfence;
  pmp_req_t      pmp;
  logic [FETCH_GRANULES-1:0] pmp_fault;
  iline_req_t    iline;
  iline_resp_t   iline_resp;
  logic          fence_i;
  logic          fence_i_done;

  enc_ifu u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .boot_addr_i           (VA_CODE + 64'h100),
      .gct_csr_i             (gct_csr),
      .gct_flush_i           (gct_flush),
      .fxu_redirect_i        (fxu_redirect),
      .idu_redirect_i        (idu_redirect),
      .bpu_ifu_ftq_i         (ftq),
      .bpu_ifu_ftq_valid_i   (1'b0),
      .ifu_bpu_ftq_ready_o   (ftq_ready),
      .bpu_ifu_prefetch_i    (prefetch),
      .ifu_idu_fetch_o       (fetch),
      .ifu_idu_fetch_valid_o (fetch_valid),
      .idu_ifu_fetch_ready_i (1'b1),
      .ifu_mmu_itlb_req_o    (itlb_req),
      .mmu_ifu_itlb_fill_i   (itlb_fill),
      .mmu_ifu_sfence_i      (sfence),
      .ifu_mmu_pmp_o         (pmp),
      .mmu_ifu_pmp_fault_i   (pmp_fault),
      .ifu_dcu_iline_o       (iline),
      .dcu_ifu_iline_ready_i (1'b1),
      .dcu_ifu_iline_i       (iline_resp),
      .gct_ifu_fence_i_i     (fence_i),
      .ifu_gct_fence_i_done_o(fence_i_done),
      .lsu_gct_sq_empty_i    (1'b1)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // PMP refuses execute of one page
  always_comb begin
    for (int g = 0; g < FETCH_GRANULES; g++) begin
      pmp_fault[g] = pmp.valid && (pmp.paddr[47:12] == PA_LOCKED[47:12]);
    end
  end

  // ==========================================================================
  // LINE REQUESTS AND FILLS
  // ==========================================================================
  typedef struct {
    logic        buf_id;
    int unsigned due;
  } pending_t;

  pending_t    fills [$];
  logic [47:6] requested [$];
  int unsigned cycle;
  int unsigned beat;
  int unsigned errors;
  int unsigned latency;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && iline.valid) begin
      fills.push_back('{buf_id: iline.buf_id, due: cycle + latency});
      requested.push_back(iline.line);
      $display("cycle %0d: line request %h", cycle, {iline.line, 6'b0});
    end
    if (rst_n && itlb_req.valid) begin
      if (itlb_req.vaddr[63:12] != VA_CODE[63:12]) begin
        $error("cycle %0d: ITLB request for %h", cycle, itlb_req.vaddr);
        errors++;
      end
    end
  end

  always_comb begin
    iline_resp = '0;
    if ((fills.size() != 0) && (cycle >= fills[0].due)) begin
      iline_resp.valid  = 1'b1;
      iline_resp.buf_id = fills[0].buf_id;
      iline_resp.beat   = 2'(beat);
      iline_resp.data   = {4{32'h0000_0013}};
      iline_resp.last   = (beat == 3);
    end
  end

  always @(posedge clk) begin
    if (iline_resp.valid) begin
      if (beat == 3) begin
        beat <= 0;
        void'(fills.pop_front());
      end else begin
        beat <= beat + 1;
      end
    end
  end

  // ==========================================================================
  // STEPS
  // ==========================================================================
  task automatic fill_page(logic [63:0] va, logic [47:0] pa, logic x, logic u);
    itlb_fill       <= '0;
    itlb_fill.valid <= 1'b1;
    itlb_fill.vaddr <= va;
    itlb_fill.ppn   <= pa[47:12];
    itlb_fill.size  <= PAGE_4K;
    itlb_fill.r     <= 1'b1;
    itlb_fill.x     <= x;
    itlb_fill.u     <= u;
    itlb_fill.asid  <= ASID;
    @(posedge clk);
    itlb_fill <= '0;
  endtask

  task automatic hint(logic [63:0] va);
    prefetch.valid <= 1'b1;
    prefetch.addr  <= va;
    @(posedge clk);
    prefetch <= '0;
    repeat (12) @(posedge clk);
  endtask

  // Expect exactly these line requests since the last call
  task automatic expect_lines(string step, logic [47:0] lines[$]);
    if (requested.size() != lines.size()) begin
      $error("%s: %0d line requests, expected %0d", step, requested.size(), lines.size());
      errors++;
    end else begin
      foreach (lines[index]) begin
        if (requested[index] != lines[index][47:6]) begin
          $error("%s: line request %h, expected %h", step, {requested[index], 6'b0}, lines[index]);
          errors++;
        end
      end
    end
    requested.delete();
  endtask

  task automatic wait_fills();
    while (fills.size() != 0) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  // ==========================================================================
  // DROP COUNTS
  // ==========================================================================
  int unsigned dropped_itlb_miss;
  int unsigned dropped_no_exec;
  int unsigned dropped_pmp;
  int unsigned dropped_other;
  int unsigned cached;

  always @(posedge clk) begin
    if (rst_n) begin
      dropped_itlb_miss += int'(u_dut.prefetch_drop.itlb_miss);
      dropped_no_exec   += int'(u_dut.prefetch_drop.no_exec);
      dropped_pmp       += int'(u_dut.prefetch_drop.pmp);
      dropped_other     += int'($countones(u_dut.prefetch_drop.other));
      cached            += int'(u_dut.prefetch_drop.cached);
    end
  end

  task automatic expect_count(string name, int unsigned seen, int unsigned wanted);
    if (seen != wanted) begin
      $error("%s: %0d, expected %0d", name, seen, wanted);
      errors++;
    end
  endtask

  // ==========================================================================
  // TEST
  // ==========================================================================
  initial begin
    logic [47:0] none[$];
    int unsigned done_cycle;

    rst_n        = 1'b0;
    gct_csr      = '0;
    gct_csr.priv = PRIV_S;
    gct_csr.satp_mode = SATP_MODE_SV39;
    gct_csr.satp_asid = ASID;
    gct_flush    = '0;
    fxu_redirect = '0;
    idu_redirect = '0;
    ftq          = '0;
    prefetch     = '0;
    itlb_fill    = '0;
    sfence       = '0;
    fence_i      = 1'b0;
    cycle        = 0;
    beat         = 0;
    errors       = 0;
    latency      = LATENCY;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Pages go into the ITLB while the tags are walked
    fill_page(VA_CODE, PA_CODE, 1'b1, 1'b0);
    fill_page(VA_NEXT, PA_NEXT, 1'b1, 1'b0);
    fill_page(VA_DATA, PA_DATA, 1'b0, 1'b0);
    fill_page(VA_USER, PA_USER, 1'b1, 1'b1);
    fill_page(VA_LOCKED, PA_LOCKED, 1'b1, 1'b0);
    fill_page(VA_DEVICE, PA_DEVICE, 1'b1, 1'b0);

    // The boot fetch misses, and its next line follows
    repeat (300) @(posedge clk);
    wait_fills();
    expect_lines("boot miss and next line", '{PA_CODE + 48'h100, PA_CODE + 48'h140});

    // A stop leaves F0 idle, so hints take the ITLB
    idu_redirect.valid <= 1'b1;
    idu_redirect.pc    <= VA_CODE + 64'h200;
    idu_redirect.stop  <= 1'b1;
    @(posedge clk);
    idu_redirect <= '0;
    repeat (4) @(posedge clk);

    hint(VA_NEXT + 64'h48);
    wait_fills();
    expect_lines("hint to an executable page", '{PA_NEXT + 48'h40});
    hint(VA_NEXT + 64'h7C);
    expect_lines("hint to a cached line", none);
    hint(VA_ABSENT + 64'h80);
    hint(VA_DATA + 64'h80);
    hint(VA_USER + 64'h80);
    hint(VA_LOCKED + 64'h80);
    hint(VA_DEVICE + 64'h80);
    hint(VA_WILD);
    repeat (20) @(posedge clk);
    expect_lines("refused hints", none);
    expect_count("dropped for an ITLB miss", dropped_itlb_miss, 1);
    expect_count("dropped for no execute", dropped_no_exec, 2);
    expect_count("dropped by PMP", dropped_pmp, 1);
    expect_count("dropped for other reasons", dropped_other, 2);
    expect_count("found cached", cached, 1);

    // SFENCE.VMA while the fill is out: the line is not installed
    hint(VA_NEXT + 64'h100);
    sfence.valid <= 1'b1;
    @(posedge clk);
    sfence <= '0;
    wait_fills();
    expect_lines("hint before SFENCE.VMA", '{PA_NEXT + 48'h100});
    hint(VA_NEXT + 64'h100);
    expect_lines("hint after SFENCE.VMA, page gone", none);
    expect_count("dropped for an ITLB miss after the fence", dropped_itlb_miss, 2);
    fill_page(VA_NEXT, PA_NEXT, 1'b1, 1'b0);
    hint(VA_NEXT + 64'h100);
    wait_fills();
    expect_lines("hint again after SFENCE.VMA", '{PA_NEXT + 48'h100});

    // FENCE.I while the fill is out: the fence does not wait for it, and
    // the beats that come after the walk are not installed
    latency = LATENCY_LONG;
    hint(VA_NEXT + 64'h180);
    fence_i <= 1'b1;
    while (!fence_i_done) begin
      @(posedge clk);
    end
    done_cycle = cycle;
    if (fills.size() == 0) begin
      $error("FENCE.I waited for the killed prefetch fill");
      errors++;
    end
    @(posedge clk);
    fence_i <= 1'b0;
    wait_fills();
    expect_lines("hint before FENCE.I", '{PA_NEXT + 48'h180});
    latency = LATENCY;
    hint(VA_NEXT + 64'h180);
    wait_fills();
    expect_lines("hint again after FENCE.I", '{PA_NEXT + 48'h180});

    $display("fence done at cycle %0d, drops: ITLB miss %0d, no execute %0d, PMP %0d, other %0d, cached %0d",
             done_cycle, dropped_itlb_miss, dropped_no_exec, dropped_pmp, dropped_other, cached);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule

// Trap values of guest fetch faults given to the GCT: guest-page faults of the walk, guest addresses too wide, host faults.
module tb_ifu_fetch_htrap;

  import enc_pkg::*;
  import enc_ifu_pkg::*;

  // ==========================================================================
  // SETTINGS
  // ==========================================================================
  localparam int unsigned WATCHDOG = 20000;
  localparam int unsigned LATENCY = 10;
  localparam logic [15:0] ASID = 16'd2;
  localparam logic [13:0] VMID = 14'd5;

  localparam logic [63:0] VA_CODE = 64'h0000_0000_0001_0000;
  localparam logic [63:0] VA_ABSENT = 64'h0000_0000_0001_1000;
  localparam logic [47:0] PA_CODE = 48'h0000_8001_0000;
  localparam logic [63:0] GPA_SHIFT = 64'h0000_0000_0004_0c01;
  localparam logic [63:0] VA_WIDE = 64'h0000_0200_0000_0040;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                      clk;
  logic                      rst_n;
  csr_state_t                gct_csr;
  flush_t                    gct_flush;
  redirect_t                 fxu_redirect;
  idu_redirect_t             idu_redirect;
  ftq_entry_t                ftq;
  logic                      ftq_valid;
  logic                      ftq_ready;
  fetch_packet_t             fetch;
  logic                      fetch_valid;
  itlb_req_t                 itlb_req;
  itlb_fill_t                itlb_fill;
  pmp_req_t                  pmp;
  iline_req_t                iline;
  iline_resp_t               iline_resp;
  logic                      fence_i_done;
  hyp_trap_t                 htrap;

  enc_ifu u_dut (
    .clk_i                 (clk),
    .rst_ni                (rst_n),
    .boot_addr_i           (VA_CODE + 64'h100),
    .gct_csr_i             (gct_csr),
    .gct_flush_i           (gct_flush),
    .fxu_redirect_i        (fxu_redirect),
    .idu_redirect_i        (idu_redirect),
    .bpu_ifu_ftq_i         (ftq),
    .bpu_ifu_ftq_valid_i   (ftq_valid),
    .ifu_bpu_ftq_ready_o   (ftq_ready),
    .bpu_ifu_prefetch_i    ('0),
    .ifu_idu_fetch_o       (fetch),
    .ifu_idu_fetch_valid_o (fetch_valid),
    .idu_ifu_fetch_ready_i (1'b1),
    .ifu_mmu_itlb_req_o    (itlb_req),
    .mmu_ifu_itlb_fill_i   (itlb_fill),
    .mmu_ifu_sfence_i      ('0),
    .ifu_mmu_pmp_o         (pmp),
    .mmu_ifu_pmp_fault_i   ('0),
    .ifu_dcu_iline_o       (iline),
    .dcu_ifu_iline_ready_i (1'b1),
    .dcu_ifu_iline_i       (iline_resp),
    .gct_ifu_fence_i_i     (1'b0),
    .ifu_gct_fence_i_done_o(fence_i_done),
    .lsu_gct_sq_empty_i    (1'b1),
    .ifu_gct_fetch_htrap_o (htrap)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // FTQ, LINES AND THE WALK SIDE
  // ==========================================================================
  // Sequential 32-byte blocks from the last redirect
  logic [63:0] next_block;

  always @(posedge clk) begin
    if (rst_n && ftq_valid && ftq_ready) begin
      next_block <= next_block + 64'd32;
    end
  end

  always_comb begin
    ftq          = '0;
    ftq.start_pc = next_block;
    ftq.end_pc   = {next_block[63:5], 5'd0} + 64'd32;
    ftq_valid    = rst_n;
  end

  typedef struct {
    logic        buf_id;
    int unsigned due;
  } pending_t;

  pending_t    fills[$];
  int unsigned cycle;
  int unsigned beat;
  int unsigned errors;
  int unsigned checks;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && iline.valid) begin
      fills.push_back('{buf_id: iline.buf_id, due: cycle + LATENCY});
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

  // The code page is a guest page. Every other page misses and is answered
  // with a guest-page fault met on a VS-stage PTE read.
  always @(posedge clk) begin
    itlb_fill <= '0;
    if (rst_n && itlb_req.valid && !itlb_fill.valid) begin
      itlb_fill.valid <= 1'b1;
      itlb_fill.vaddr <= itlb_req.vaddr;
      itlb_fill.asid  <= ASID;
      itlb_fill.virt  <= 1'b1;
      itlb_fill.vmid  <= VMID;
      if (itlb_req.vaddr[63:12] == VA_CODE[63:12]) begin
        itlb_fill.ppn  <= PA_CODE[47:12];
        itlb_fill.size <= PAGE_4K;
        itlb_fill.r    <= 1'b1;
        itlb_fill.x    <= 1'b1;
      end else begin
        itlb_fill.exc.valid       <= 1'b1;
        itlb_fill.exc.cause       <= EXC_INSTR_GUEST_PAGE;
        itlb_fill.htrap.gva       <= 1'b1;
        itlb_fill.htrap.pte_read  <= 1'b1;
        itlb_fill.htrap.gpa_shift <= GPA_SHIFT;
      end
    end
  end

  // ==========================================================================
  // CHECKS
  // ==========================================================================
  // The first fault packet after a redirect carries the trap values beside
  // it, and nothing follows it
  task automatic expect_fault(string what, logic [63:0] pc, exc_cause_e cause, hyp_trap_t want);
    int unsigned waited;
    waited = 0;
    while (!(fetch_valid && fetch.exc.valid) && (waited < 2000)) begin
      @(posedge clk);
      waited++;
    end
    checks++;
    if (!fetch_valid || (fetch.exc.cause != cause) || ({fetch.pc[63:4], fetch.first} != pc)) begin
      $error("%s: fault packet %0d pc %h cause %0d", what, fetch_valid, fetch.pc, fetch.exc.cause);
      errors++;
    end
    if (htrap != want) begin
      $error("%s: trap values %p, expected %p", what, htrap, want);
      errors++;
    end
    repeat (20) @(posedge clk);
    checks++;
    if (fetch_valid || (htrap != want)) begin
      $error("%s: fetch went on after the fault, or the trap values changed", what);
      errors++;
    end
  endtask

  task automatic redirect(logic [63:0] pc);
    gct_flush.valid <= 1'b1;
    gct_flush.pc    <= pc;
    next_block      <= pc;
    @(posedge clk);
    gct_flush <= '0;
  endtask

  // ==========================================================================
  // TEST
  // ==========================================================================
  initial begin
    rst_n              = 1'b0;
    gct_csr            = '0;
    gct_csr.priv       = PRIV_S;
    gct_csr.virt       = 1'b1;
    gct_csr.satp_mode  = SATP_MODE_SV39;
    gct_csr.satp_asid  = 16'd1;
    gct_csr.vsatp_mode = SATP_MODE_SV39;
    gct_csr.vsatp_asid = ASID;
    gct_csr.hgatp_mode = HGATP_MODE_SV39X4;
    gct_csr.hgatp_vmid = VMID;
    gct_flush          = '0;
    fxu_redirect       = '0;
    idu_redirect       = '0;
    next_block         = VA_CODE + 64'h100;
    cycle              = 0;
    beat               = 0;
    errors             = 0;
    checks             = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Fetch runs off the end of the code page into a page the walk refuses
    expect_fault("guest-page fault of the walk", VA_ABSENT, EXC_INSTR_GUEST_PAGE,
                 '{gva: 1'b1, pte_read: 1'b1, gpa_shift: GPA_SHIFT});

    // vsatp Bare: a guest physical address past Sv39x4 faults at once
    gct_csr.vsatp_mode = SATP_MODE_BARE;
    redirect(VA_WIDE);
    expect_fault("guest physical address too wide", VA_WIDE, EXC_INSTR_GUEST_PAGE,
                 '{gva: 1'b1, pte_read: 1'b0, gpa_shift: VA_WIDE >> 2});

    // A host fetch fault carries no guest trap values
    gct_csr.virt = 1'b0;
    redirect(64'h0000_0040_0000_0000);
    expect_fault("host page fault", 64'h0000_0040_0000_0000, EXC_INSTR_PAGE, '0);

    $display("tb: %0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule

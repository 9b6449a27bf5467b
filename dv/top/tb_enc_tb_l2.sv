// Self-test of the L2 model and the boundary checker with a small AXI master.
module tb_enc_tb_l2;
  import enc_pkg::*;

  localparam int unsigned ROUNDS      = 200;
  localparam int unsigned RESET_ROUND = 120;
  localparam int unsigned MAX_CYCLES  = 200_000;
  localparam longint unsigned REGION  = 64'h8000_0000;
  localparam logic [3:0] AR_READ_NOT_SHARED_DIRTY = 4'b0011;
  localparam logic [3:0] AR_READ_UNIQUE           = 4'b0111;
  localparam logic [3:0] AR_CLEAN_UNIQUE          = 4'b1011;

  logic clk;
  logic rst_n;

  logic                  axi_awvalid;
  logic                  axi_awready;
  logic [AXI_ID_W-1:0]   axi_awid;
  logic [AXI_ADDR_W-1:0] axi_awaddr;
  logic [7:0]            axi_awlen;
  logic                  axi_wvalid;
  logic                  axi_wready;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [AXI_STRB_W-1:0] axi_wstrb;
  logic                  axi_wlast;
  logic                  axi_bvalid;
  logic                  axi_bready;
  logic [AXI_ID_W-1:0]   axi_bid;
  logic [1:0]            axi_bresp;
  logic                  axi_wack;
  logic                  axi_arvalid;
  logic                  axi_arready;
  logic [AXI_ID_W-1:0]   axi_arid;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [7:0]            axi_arlen;
  logic [3:0]            axi_arsnoop;
  logic                  axi_rvalid;
  logic                  axi_rready;
  logic [AXI_ID_W-1:0]   axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [3:0]            axi_rresp;
  logic                  axi_rlast;
  logic                  axi_rack;
  logic                  ace_acvalid;
  logic                  ace_acready;
  logic [AXI_ADDR_W-1:0] ace_acaddr;
  logic [3:0]            ace_acsnoop;
  logic [2:0]            ace_acprot;
  logic                  ace_crvalid;
  logic                  ace_crready;
  int unsigned           l2_outstanding;
  int unsigned           l2_errors;

  initial begin
    clk = 1'b0;
    forever begin
      #5 clk = ~clk;
    end
  end

  // ==========================================================================
  // MODEL AND CHECKER
  // ==========================================================================
  enc_tb_l2 u_l2 (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .axi_awvalid_i (axi_awvalid),
    .axi_awready_o (axi_awready),
    .axi_awid_i    (axi_awid),
    .axi_awaddr_i  (axi_awaddr),
    .axi_awlen_i   (axi_awlen),
    .axi_awsize_i  (3'd4),
    .axi_awburst_i (2'b01),
    .axi_awsnoop_i (3'd0),
    .axi_wvalid_i  (axi_wvalid),
    .axi_wready_o  (axi_wready),
    .axi_wdata_i   (axi_wdata),
    .axi_wstrb_i   (axi_wstrb),
    .axi_wlast_i   (axi_wlast),
    .axi_bvalid_o  (axi_bvalid),
    .axi_bready_i  (axi_bready),
    .axi_bid_o     (axi_bid),
    .axi_bresp_o   (axi_bresp),
    .axi_wack_i    (axi_wack),
    .axi_arvalid_i (axi_arvalid),
    .axi_arready_o (axi_arready),
    .axi_arid_i    (axi_arid),
    .axi_araddr_i  (axi_araddr),
    .axi_arlen_i   (axi_arlen),
    .axi_arsize_i  (3'd4),
    .axi_arburst_i (2'b01),
    .axi_arsnoop_i (axi_arsnoop),
    .axi_rvalid_o  (axi_rvalid),
    .axi_rready_i  (axi_rready),
    .axi_rid_o     (axi_rid),
    .axi_rdata_o   (axi_rdata),
    .axi_rresp_o   (axi_rresp),
    .axi_rlast_o   (axi_rlast),
    .axi_rack_i    (axi_rack),
    .ace_acvalid_o (ace_acvalid),
    .ace_acready_i (ace_acready),
    .ace_acaddr_o  (ace_acaddr),
    .ace_acsnoop_o (ace_acsnoop),
    .ace_acprot_o  (ace_acprot),
    .ace_crvalid_i (ace_crvalid),
    .ace_crready_o (ace_crready),
    .ace_crresp_i  (5'd0),
    .ace_cdvalid_i (1'b0),
    .ace_cdready_o (),
    .ace_cddata_i  ('0),
    .ace_cdlast_i  (1'b0),
    .race_kick_i   (1'b0),
    .race_final_i  (1'b0),
    .race_result_o (),
    .outstanding_o (l2_outstanding),
    .errors_o      (l2_errors)
  );

  enc_core_chk u_chk (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .axi_awvalid_o  (axi_awvalid),
    .axi_awready_i  (axi_awready),
    .axi_awid_o     (axi_awid),
    .axi_awaddr_o   (axi_awaddr),
    .axi_awlen_o    (axi_awlen),
    .axi_awsize_o   (3'd4),
    .axi_awburst_o  (2'b01),
    .axi_awlock_o   (1'b0),
    .axi_awcache_o  (4'd0),
    .axi_awprot_o   (3'd0),
    .axi_awsnoop_o  (3'd0),
    .axi_awdomain_o (2'd0),
    .axi_awbar_o    (2'd0),
    .axi_wvalid_o   (axi_wvalid),
    .axi_wready_i   (axi_wready),
    .axi_wdata_o    (axi_wdata),
    .axi_wstrb_o    (axi_wstrb),
    .axi_wlast_o    (axi_wlast),
    .axi_bvalid_i   (axi_bvalid),
    .axi_bready_o   (axi_bready),
    .axi_bid_i      (axi_bid),
    .axi_bresp_i    (axi_bresp),
    .axi_wack_o     (axi_wack),
    .axi_arvalid_o  (axi_arvalid),
    .axi_arready_i  (axi_arready),
    .axi_arid_o     (axi_arid),
    .axi_araddr_o   (axi_araddr),
    .axi_arlen_o    (axi_arlen),
    .axi_arsize_o   (3'd4),
    .axi_arburst_o  (2'b01),
    .axi_arlock_o   (1'b0),
    .axi_arcache_o  (4'd0),
    .axi_arprot_o   (3'd0),
    .axi_arsnoop_o  (axi_arsnoop),
    .axi_ardomain_o (2'd0),
    .axi_arbar_o    (2'd0),
    .axi_rvalid_i   (axi_rvalid),
    .axi_rready_o   (axi_rready),
    .axi_rid_i      (axi_rid),
    .axi_rdata_i    (axi_rdata),
    .axi_rresp_i    (axi_rresp),
    .axi_rlast_i    (axi_rlast),
    .axi_rack_o     (axi_rack),
    .ace_acvalid_i  (ace_acvalid),
    .ace_acready_o  (ace_acready),
    .ace_acaddr_i   (ace_acaddr),
    .ace_acsnoop_i  (ace_acsnoop),
    .ace_acprot_i   (ace_acprot),
    .ace_crvalid_o  (ace_crvalid),
    .ace_crready_i  (ace_crready),
    .ace_crresp_o   (5'd0),
    .ace_cdvalid_o  (1'b0),
    .ace_cdready_i  (1'b1),
    .ace_cddata_o   ('0),
    .ace_cdlast_o   (1'b0)
  );

  // ==========================================================================
  // MASTER
  // ==========================================================================
  typedef logic [AXI_DATA_W-1:0] beat_t;

  beat_t       shadow [longint unsigned];  // expected beat by address
  longint unsigned cycle;
  int unsigned errors;
  int unsigned reads_checked;
  int unsigned error_responses;
  int unsigned ace_reads;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic void fail(string text);
    errors++;
    $display("SELFTEST ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic beat_t random_beat();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // Snoops answered at once, with no data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ace_acready <= 1'b0;
      ace_crvalid <= 1'b0;
    end else begin
      ace_acready <= ($urandom % 2) == 0;
      if (ace_acvalid && ace_acready) begin
        ace_crvalid <= 1'b1;
      end else if (ace_crvalid && ace_crready) begin
        ace_crvalid <= 1'b0;
      end
    end
  end

  task automatic idle_master();
    axi_awvalid = 1'b0;
    axi_wvalid  = 1'b0;
    axi_arvalid = 1'b0;
    axi_bready  = 1'b0;
    axi_rready  = 1'b0;
    axi_rack    = 1'b0;
    axi_wack    = 1'b0;
    axi_awid    = '0;
    axi_awaddr  = '0;
    axi_awlen   = '0;
    axi_wdata   = '0;
    axi_wstrb   = '0;
    axi_wlast   = 1'b0;
    axi_arid    = '0;
    axi_araddr  = '0;
    axi_arlen   = '0;
    axi_arsnoop = '0;
  endtask

  // One batch: line writes on IDs 0..count-1, then line reads of the same lines
  task automatic batch(int unsigned count, bit check);
    longint unsigned lines [$];
    beat_t           data [$];
    int unsigned     responses;

    for (int unsigned i = 0; i < count; i++) begin
      lines.push_back(REGION + 64 * longint'($urandom % 256) + 64'h1000 * i);
      for (int b = 0; b < LINE_BEATS; b++) begin
        data.push_back(random_beat());
      end
    end

    // Writes: AW and W run independently
    fork
      for (int unsigned i = 0; i < count; i++) begin
        @(negedge clk);
        axi_awvalid = 1'b1;
        axi_awid    = AXI_ID_W'(i);
        axi_awaddr  = AXI_ADDR_W'(lines[i]);
        axi_awlen   = 8'(LINE_BEATS - 1);
        do @(posedge clk); while (!axi_awready);
        @(negedge clk);
        axi_awvalid = 1'b0;
      end
      for (int unsigned i = 0; i < count * LINE_BEATS; i++) begin
        @(negedge clk);
        axi_wvalid = 1'b1;
        axi_wdata  = data[i];
        axi_wstrb  = '1;
        axi_wlast  = (i % LINE_BEATS) == LINE_BEATS - 1;
        do @(posedge clk); while (!axi_wready);
        @(negedge clk);
        axi_wvalid = 1'b0;
      end
      begin
        responses = 0;
        while (responses < count) begin
          @(negedge clk);
          axi_wack   = 1'b0;
          axi_bready = ($urandom % 4) != 0;
          @(posedge clk);
          if (axi_bvalid && axi_bready) begin
            responses++;
            @(negedge clk);
            axi_bready = 1'b0;
            axi_wack   = 1'b1;
          end
        end
        @(negedge clk);
        axi_wack = 1'b0;
      end
    join
    for (int unsigned i = 0; i < count; i++) begin
      for (int b = 0; b < LINE_BEATS; b++) begin
        shadow[lines[i] + 16 * b] = data[i*LINE_BEATS+b];
      end
    end

    // Reads in reverse order, answered in any order
    fork
      for (int i = int'(count) - 1; i >= 0; i--) begin
        @(negedge clk);
        axi_arvalid = 1'b1;
        axi_arid    = AXI_ID_W'(i);
        axi_araddr  = AXI_ADDR_W'(lines[i]);
        axi_arlen   = 8'(LINE_BEATS - 1);
        do @(posedge clk); while (!axi_arready);
        @(negedge clk);
        axi_arvalid = 1'b0;
      end
      begin
        int unsigned beats [16];
        int unsigned done = 0;
        foreach (beats[i]) begin
          beats[i] = 0;
        end
        while (done < count) begin
          @(negedge clk);
          axi_rack   = 1'b0;
          axi_rready = ($urandom % 4) != 0;
          @(posedge clk);
          if (axi_rvalid && axi_rready) begin
            automatic int id = int'(axi_rid);
            automatic longint unsigned address = lines[id] + 16 * beats[id];
            if (check && axi_rdata !== shadow[address]) begin
              fail($sformatf("read %h: %h, expected %h", address, axi_rdata, shadow[address]));
            end
            reads_checked++;
            beats[id]++;
            if (axi_rlast) begin
              done++;
              @(negedge clk);
              axi_rready = 1'b0;
              axi_rack   = 1'b1;
            end
          end
        end
        @(negedge clk);
        axi_rack = 1'b0;
      end
    join
  endtask

  // Single-beat read expecting an error response
  task automatic error_read(longint unsigned address, logic [1:0] expected);
    @(negedge clk);
    axi_arvalid = 1'b1;
    axi_arid    = AXI_ID_IO;
    axi_araddr  = AXI_ADDR_W'(address);
    axi_arlen   = '0;
    do @(posedge clk); while (!axi_arready);
    @(negedge clk);
    axi_arvalid = 1'b0;
    axi_rready  = 1'b1;
    do @(posedge clk); while (!axi_rvalid);
    if (axi_rresp[1:0] != expected) begin
      fail($sformatf("read %h: response %b, expected %b", address, axi_rresp[1:0], expected));
    end
    error_responses++;
    @(negedge clk);
    axi_rready = 1'b0;
    axi_rack   = 1'b1;
    @(negedge clk);
    axi_rack = 1'b0;
  endtask

  // One line read with an ACE request type, alone on the bus. Returns the
  // response of the first beat, the beats and the cycles from the address
  // handshake to the first beat.
  task automatic ace_read(logic [AXI_ID_W-1:0] id, longint unsigned address, logic [3:0] snoop,
                          output logic [1:0] resp, output int unsigned beats,
                          output int unsigned wait_cycles);
    longint unsigned accepted;
    @(negedge clk);
    axi_arvalid = 1'b1;
    axi_arid    = id;
    axi_araddr  = AXI_ADDR_W'(address);
    axi_arlen   = 8'(LINE_BEATS - 1);
    axi_arsnoop = snoop;
    do @(posedge clk); while (!axi_arready);
    accepted = cycle;
    @(negedge clk);
    axi_arvalid = 1'b0;
    axi_arsnoop = '0;
    beats       = 0;
    forever begin
      axi_rready = 1'b1;
      @(posedge clk);
      if (axi_rvalid && axi_rready && axi_rid == id) begin
        if (beats == 0) begin
          resp        = axi_rresp[1:0];
          wait_cycles = int'(cycle - accepted);
        end
        beats++;
        if (axi_rlast) begin
          break;
        end
      end
      @(negedge clk);
    end
    @(negedge clk);
    axi_rready = 1'b0;
    axi_rack   = 1'b1;
    @(negedge clk);
    axi_rack = 1'b0;
    ace_reads++;
  endtask

  task automatic expect_read(string what, logic [1:0] resp, int unsigned beats,
                             logic [1:0] want_resp, int unsigned want_beats);
    if (resp != want_resp || beats != want_beats) begin
      fail($sformatf("%s: response %b in %0d beats, expected %b in %0d", what, resp, beats,
                     want_resp, want_beats));
    end
  endtask

  // Per-line latency, ownership errors of chosen lines, CleanUnique in one
  // transfer and the order checks, with the lines the self-test run names
  localparam longint unsigned SLOW_LINE   = 64'h8004_0000;
  localparam longint unsigned ERROR_LINE  = 64'h8004_1000;
  localparam longint unsigned DURING_LINE = 64'h8004_2000;
  localparam longint unsigned BEFORE_LINE = 64'h8004_3000;
  localparam longint unsigned MARK_LINE   = 64'h8004_4000;
  localparam longint unsigned CLEAN_LINE  = 64'h8004_5000;
  localparam longint unsigned START_LINE  = 64'h8004_6000;
  localparam int unsigned     SLOW_CYCLES  = 150;
  localparam int unsigned     ERROR_CYCLES = 60;

  task automatic ace_checks();
    logic [1:0]  resp;
    int unsigned beats;
    int unsigned wait_cycles;
    logic [1:0]  slow_resp;
    int unsigned slow_beats;
    int unsigned slow_wait;

    // Slow line, with the DURING line read while it is open
    fork
      ace_read(AXI_ID_W'(0), SLOW_LINE, AR_READ_NOT_SHARED_DIRTY, slow_resp, slow_beats,
               slow_wait);
      begin
        repeat (20) @(negedge clk);
        ace_read(AXI_ID_W'(1), DURING_LINE, AR_READ_NOT_SHARED_DIRTY, resp, beats, wait_cycles);
        expect_read("read during the slow line", resp, beats, 2'b00, LINE_BEATS);
        if (wait_cycles >= SLOW_CYCLES) begin
          fail($sformatf("read of another line took %0d cycles", wait_cycles));
        end
      end
    join
    expect_read("slow line", slow_resp, slow_beats, 2'b00, LINE_BEATS);
    if (slow_wait < SLOW_CYCLES) begin
      fail($sformatf("slow line answered after %0d cycles, set to %0d", slow_wait, SLOW_CYCLES));
    end

    // Ownership of the error line fails, a shared read of it does not
    ace_read(AXI_ID_W'(2), ERROR_LINE, AR_READ_UNIQUE, resp, beats, wait_cycles);
    expect_read("ReadUnique of the error line", resp, beats, 2'b10, LINE_BEATS);
    if (wait_cycles < ERROR_CYCLES) begin
      fail($sformatf("ownership error after %0d cycles, set to %0d", wait_cycles, ERROR_CYCLES));
    end
    ace_read(AXI_ID_W'(2), ERROR_LINE, AR_CLEAN_UNIQUE, resp, beats, wait_cycles);
    expect_read("CleanUnique of the error line", resp, beats, 2'b10, 1);
    ace_read(AXI_ID_W'(3), ERROR_LINE, AR_READ_NOT_SHARED_DIRTY, resp, beats, wait_cycles);
    expect_read("ReadNotSharedDirty of the error line", resp, beats, 2'b00, LINE_BEATS);
    ace_read(AXI_ID_W'(3), CLEAN_LINE, AR_CLEAN_UNIQUE, resp, beats, wait_cycles);
    expect_read("CleanUnique", resp, beats, 2'b00, 1);
    ace_read(AXI_ID_W'(4), CLEAN_LINE, AR_READ_UNIQUE, resp, beats, wait_cycles);
    expect_read("ReadUnique", resp, beats, 2'b00, LINE_BEATS);

    // BEFORE line ahead of the mark, read again after the start line
    ace_read(AXI_ID_W'(5), BEFORE_LINE, 4'b0000, resp, beats, wait_cycles);
    ace_read(AXI_ID_W'(5), START_LINE, 4'b0000, resp, beats, wait_cycles);
    ace_read(AXI_ID_W'(5), BEFORE_LINE, 4'b0000, resp, beats, wait_cycles);
    ace_read(AXI_ID_W'(5), MARK_LINE, 4'b0000, resp, beats, wait_cycles);
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    idle_master();
    rst_n  = 1'b0;
    cycle  = 0;
    errors = 0;
    ace_reads = 0;
    enc_tb_pkg::memory.delete();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned round = 0; round < ROUNDS; round++) begin
      if (round == RESET_ROUND) begin
        // Reset with a batch in flight: the model must drop it and answer
        // nothing stale afterwards, which the checker's open-ID rules catch.
        fork
          batch(6, 1'b0);
          begin
            wait (l2_outstanding != 0);
            repeat ($urandom_range(2, 30)) @(posedge clk);
          end
        join_any
        disable fork;
        #2 rst_n = 1'b0;
        idle_master();
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        if (l2_outstanding != 0) begin
          fail("transactions left after reset");
        end
        shadow.delete();
        continue;
      end
      batch($urandom_range(1, 8), 1'b1);
    end

    ace_checks();

    if ($test$plusargs("L2_ERRORS")) begin
      error_read(64'h9000_0040, 2'b10);
      error_read(64'h2000_0000, 2'b11);
    end

    repeat (40) @(negedge clk);
    $display("SELFTEST reads %0d, ACE reads %0d, error responses %0d, errors %0d, L2 errors %0d",
             reads_checked, ace_reads, error_responses, errors, l2_errors);
    if (errors == 0 && l2_errors == 0 && reads_checked > 0 && ace_reads == 11) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("L2 self-test failed");
    end
    $finish;
  end

  initial begin
    wait (cycle >= MAX_CYCLES);
    $display("TEST FAILED");
    $error("cycle watchdog expired");
    $finish;
  end

endmodule

// Top-level testbench: the core, the L2 model and the Spike-compared scoreboard.
module tb_enc_core;
  import enc_pkg::*;

  localparam longint unsigned BOOT_ADDR = 64'h8000_0000;

  logic clk;
  logic rst_n;

  // ==========================================================================
  // SETTINGS
  // ==========================================================================
  string           elf_path;
  string           trace_path;
  longint unsigned max_cycles;
  longint unsigned stall_cycles;
  longint unsigned reset_at;
  int unsigned     reset_count;
  int unsigned     dispatch_scalar;
  int unsigned     seed;

  initial begin
    if (!$value$plusargs("ELF=%s", elf_path)) begin
      elf_path = "";
    end
    if (!$value$plusargs("TRACE=%s", trace_path)) begin
      trace_path = "";
    end
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) begin
      max_cycles = 400_000;
    end
    if (!$value$plusargs("STALL_CYCLES=%d", stall_cycles)) begin
      stall_cycles = 20_000;
    end
    if (!$value$plusargs("RESET_AT=%d", reset_at)) begin
      reset_at = 0;
    end
    if (!$value$plusargs("RESET_COUNT=%d", reset_count)) begin
      reset_count = 1;
    end
    if (!$value$plusargs("SCALAR=%d", dispatch_scalar)) begin
      dispatch_scalar = 0;
    end
    if ($value$plusargs("SEED=%d", seed)) begin
      void'($urandom(seed));
    end
  end

  // ==========================================================================
  // CLOCK, RESET, INPUTS
  // ==========================================================================
  initial begin
    clk = 1'b0;
    forever begin
      #5 clk = ~clk;
    end
  end

  longint unsigned cycle;
  logic [63:0]     time_count;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_count <= '0;
    end else begin
      time_count <= time_count + 1'b1;
    end
  end

  // ==========================================================================
  // CORE AND L2
  // ==========================================================================
  logic                  axi_awvalid;
  logic                  axi_awready;
  logic [AXI_ID_W-1:0]   axi_awid;
  logic [AXI_ADDR_W-1:0] axi_awaddr;
  logic [7:0]            axi_awlen;
  logic [2:0]            axi_awsize;
  logic [1:0]            axi_awburst;
  logic                  axi_awlock;
  logic [3:0]            axi_awcache;
  logic [2:0]            axi_awprot;
  logic [2:0]            axi_awsnoop;
  logic [1:0]            axi_awdomain;
  logic [1:0]            axi_awbar;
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
  logic [2:0]            axi_arsize;
  logic [1:0]            axi_arburst;
  logic                  axi_arlock;
  logic [3:0]            axi_arcache;
  logic [2:0]            axi_arprot;
  logic [3:0]            axi_arsnoop;
  logic [1:0]            axi_ardomain;
  logic [1:0]            axi_arbar;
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
  logic [4:0]            ace_crresp;
  logic                  ace_cdvalid;
  logic                  ace_cdready;
  logic [AXI_DATA_W-1:0] ace_cddata;
  logic                  ace_cdlast;
  int unsigned           l2_outstanding;
  int unsigned           l2_errors;

  enc_core u_core (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .boot_addr_i    (BOOT_ADDR),
    .hart_id_i      ('0),
    .irq_m_ext_i    (1'b0),
    .irq_s_ext_i    (1'b0),
    .irq_m_timer_i  (1'b0),
    .irq_m_soft_i   (1'b0),
    .irq_s_timer_i  (1'b0),
    .irq_s_soft_i   (1'b0),
    .time_i         (time_count),
    .axi_awvalid_o  (axi_awvalid),
    .axi_awready_i  (axi_awready),
    .axi_awid_o     (axi_awid),
    .axi_awaddr_o   (axi_awaddr),
    .axi_awlen_o    (axi_awlen),
    .axi_awsize_o   (axi_awsize),
    .axi_awburst_o  (axi_awburst),
    .axi_awlock_o   (axi_awlock),
    .axi_awcache_o  (axi_awcache),
    .axi_awprot_o   (axi_awprot),
    .axi_awsnoop_o  (axi_awsnoop),
    .axi_awdomain_o (axi_awdomain),
    .axi_awbar_o    (axi_awbar),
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
    .axi_arsize_o   (axi_arsize),
    .axi_arburst_o  (axi_arburst),
    .axi_arlock_o   (axi_arlock),
    .axi_arcache_o  (axi_arcache),
    .axi_arprot_o   (axi_arprot),
    .axi_arsnoop_o  (axi_arsnoop),
    .axi_ardomain_o (axi_ardomain),
    .axi_arbar_o    (axi_arbar),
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
    .ace_crresp_o   (ace_crresp),
    .ace_cdvalid_o  (ace_cdvalid),
    .ace_cdready_i  (ace_cdready),
    .ace_cddata_o   (ace_cddata),
    .ace_cdlast_o   (ace_cdlast)
  );

  bind enc_core enc_tb_commit_mon u_commit_mon (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .gct_complete        (gct_complete),
    .gct_flush           (gct_flush),
    .lsu_dcu_drain       (lsu_dcu_drain),
    .dcu_lsu_drain_ready (dcu_lsu_drain_ready),
    .lsu_dcu_io          (lsu_dcu_io),
    .int_prf             (u_fxu.prf_q),
    .fp_prf              (u_fpu.prf_q)
  );

  bind enc_core enc_tb_restart_mon u_restart_mon (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .fxu_redirect     (fxu_redirect),
    .gct_flush        (gct_flush),
    .idu_redirect     (idu_redirect),
    .idu_dispatch     (idu_dispatch),
    .bpu_ifu_prefetch (bpu_ifu_prefetch),
    .prefetch_probe   (u_ifu.prefetch_probe),
    .prefetch_alloc   (u_ifu.prefetch_alloc),
    .group_held       (u_idu.u_group.g2_valid_q)
  );

  enc_tb_l2 u_l2 (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .axi_awvalid_i  (axi_awvalid),
    .axi_awready_o  (axi_awready),
    .axi_awid_i     (axi_awid),
    .axi_awaddr_i   (axi_awaddr),
    .axi_awlen_i    (axi_awlen),
    .axi_awsize_i   (axi_awsize),
    .axi_awburst_i  (axi_awburst),
    .axi_awsnoop_i  (axi_awsnoop),
    .axi_wvalid_i   (axi_wvalid),
    .axi_wready_o   (axi_wready),
    .axi_wdata_i    (axi_wdata),
    .axi_wstrb_i    (axi_wstrb),
    .axi_wlast_i    (axi_wlast),
    .axi_bvalid_o   (axi_bvalid),
    .axi_bready_i   (axi_bready),
    .axi_bid_o      (axi_bid),
    .axi_bresp_o    (axi_bresp),
    .axi_wack_i     (axi_wack),
    .axi_arvalid_i  (axi_arvalid),
    .axi_arready_o  (axi_arready),
    .axi_arid_i     (axi_arid),
    .axi_araddr_i   (axi_araddr),
    .axi_arlen_i    (axi_arlen),
    .axi_arsize_i   (axi_arsize),
    .axi_arburst_i  (axi_arburst),
    .axi_arsnoop_i  (axi_arsnoop),
    .axi_rvalid_o   (axi_rvalid),
    .axi_rready_i   (axi_rready),
    .axi_rid_o      (axi_rid),
    .axi_rdata_o    (axi_rdata),
    .axi_rresp_o    (axi_rresp),
    .axi_rlast_o    (axi_rlast),
    .axi_rack_i     (axi_rack),
    .ace_acvalid_o  (ace_acvalid),
    .ace_acready_i  (ace_acready),
    .ace_acaddr_o   (ace_acaddr),
    .ace_acsnoop_o  (ace_acsnoop),
    .ace_acprot_o   (ace_acprot),
    .ace_crvalid_i  (ace_crvalid),
    .ace_crready_o  (ace_crready),
    .ace_crresp_i   (ace_crresp),
    .ace_cdvalid_i  (ace_cdvalid),
    .ace_cdready_o  (ace_cdready),
    .ace_cddata_i   (ace_cddata),
    .ace_cdlast_i   (ace_cdlast),
    .outstanding_o  (l2_outstanding),
    .errors_o       (l2_errors)
  );

  // ==========================================================================
  // IMAGE
  // ==========================================================================
  function automatic bit load_image();
    if (!enc_tb_pkg::load_elf(elf_path)) begin
      return 0;
    end
    if (enc_tb_pkg::symbol("enc_dispatch_mode") == '1 || enc_tb_pkg::symbol("tohost") == '1
        || enc_tb_pkg::symbol("enc_sync") == '1) begin
      $display("TB: %s lacks enc_dispatch_mode, enc_sync or tohost", elf_path);
      return 0;
    end
    enc_tb_pkg::mem_write_dword(enc_tb_pkg::symbol("enc_dispatch_mode"),
                                64'(dispatch_scalar) << MDISPCTL_SCALAR_BIT);
    return 1;
  endfunction

  task automatic finish(bit pass, string reason);
    enc_tb_pkg::scoreboard.report();
    $display("TB: %s at cycle %0d", reason, cycle);
    if (pass) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%s", reason);
    end
    $finish;
  endtask

  // ==========================================================================
  // RUN
  // ==========================================================================
  initial begin
    rst_n = 1'b0;
    cycle = 0;
    enc_tb_pkg::scoreboard = new();
    #1;
    if (!load_image() || !enc_tb_pkg::scoreboard.load(trace_path)) begin
      finish(1'b0, "cannot load the program or its reference trace");
    end
    $display("TB: %s, %0d reference commits, %s dispatch", elf_path,
             enc_tb_pkg::scoreboard.trace.size(), dispatch_scalar ? "scalar" : "grouped");
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
  end

  // Reset in mid-traffic, core and L2 model together. The program is rerun
  // from its image, so the comparison restarts at enc_sync.
  initial begin
    if (reset_at != 0) begin
      for (int unsigned count = 0; count < reset_count; count++) begin
        wait (cycle >= reset_at * (count + 1) && l2_outstanding != 0);
        #($urandom_range(1, 9));
        rst_n = 1'b0;
        $display("TB: reset %0d asserted at cycle %0d with %0d L2 transactions open", count + 1,
                 cycle, l2_outstanding);
        repeat ($urandom_range(1, 12)) @(negedge clk);
        void'(load_image());
        enc_tb_pkg::scoreboard.restart();
        rst_n = 1'b1;
      end
    end
  end

  // Instruction-fetch reads on the bus, printed with +FETCH_LOG
  bit fetch_log;

  initial begin
    fetch_log = $test$plusargs("FETCH_LOG");
  end

  always @(posedge clk) begin
    if (fetch_log && rst_n) begin
      if (axi_arvalid && axi_arready
          && (axi_arid == AXI_ID_ICACHE0 || axi_arid == AXI_ID_ICACHE1)) begin
        $display("FETCH cycle %0d read %h id %0d", cycle, axi_araddr, axi_arid);
      end
      if (axi_rvalid && axi_rready && axi_rlast
          && (axi_rid == AXI_ID_ICACHE0 || axi_rid == AXI_ID_ICACHE1)) begin
        $display("FETCH cycle %0d last beat id %0d", cycle, axi_rid);
      end
    end
  end

  // Progress seen by the scoreboard, reset included
  longint unsigned last_progress;
  int unsigned     seen_commits;

  // End of test and watchdogs
  always @(posedge clk) begin
    if (enc_tb_pkg::scoreboard != null) begin
      if (enc_tb_pkg::scoreboard.errors != 0) begin
        finish(1'b0, "commit mismatch");
      end else if (l2_errors != 0) begin
        finish(1'b0, "L2 protocol error");
      end else if (enc_tb_pkg::scoreboard.done) begin
        finish(enc_tb_pkg::scoreboard.passed(), "tohost written");
      end else if (cycle >= max_cycles) begin
        finish(1'b0, "cycle watchdog expired");
      end else if (cycle > last_progress + stall_cycles) begin
        finish(1'b0, "no commit within the stall limit");
      end
    end
  end


  always @(posedge clk) begin
    if (!rst_n) begin
      last_progress <= cycle;
    end else if (enc_tb_pkg::scoreboard != null
                 && enc_tb_pkg::scoreboard.rtl_commits != seen_commits) begin
      seen_commits  <= enc_tb_pkg::scoreboard.rtl_commits;
      last_progress <= cycle;
    end
  end

endmodule

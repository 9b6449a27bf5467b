// Gate-level testbench: the netlist out of reset from unknown state, or one program checked against Spike's stores.
module tb_enc_gate;
  import enc_pkg::*;

  localparam longint unsigned BOOT_ADDR    = 64'h8000_0000;
  localparam int unsigned     RESET_CYCLES = 8;
  localparam int unsigned     POLL_CYCLES  = 256;   // between reads of the tohost line
  localparam int unsigned     QUIET_CYCLES = 64;    // bus idle after the flush

  logic clk;
  logic rst_n;

  // ==========================================================================
  // SETTINGS
  // ==========================================================================
  string           elf_path;
  string           stores_path;
  longint unsigned max_cycles;
  longint unsigned check_cycles;    // reset check only, when nonzero
  int unsigned     seed;

  initial begin
    if (!$value$plusargs("ELF=%s", elf_path)) begin
      elf_path = "";
    end
    if (!$value$plusargs("STORES=%s", stores_path)) begin
      stores_path = "";
    end
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) begin
      max_cycles = 50_000;
    end
    if (!$value$plusargs("RESET_CHECK=%d", check_cycles)) begin
      check_cycles = 0;
    end
    if ($value$plusargs("SEED=%d", seed)) begin
      void'($urandom(seed));
    end
  end

  // ==========================================================================
  // CLOCK AND TIME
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
  int unsigned           race_result;
  int unsigned           x_errors;
  longint unsigned       x_samples;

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
    .race_kick_i    (1'b0),
    .race_final_i   (1'b0),
    .race_result_o  (race_result),
    .outstanding_o  (l2_outstanding),
    .errors_o       (l2_errors)
  );

  enc_gate_known u_known (
    .clk_i          (clk),
    .check_i        (rst_n),
    .axi_awvalid_i  (axi_awvalid),
    .axi_awid_i     (axi_awid),
    .axi_awaddr_i   (axi_awaddr),
    .axi_awlen_i    (axi_awlen),
    .axi_awsize_i   (axi_awsize),
    .axi_awburst_i  (axi_awburst),
    .axi_awlock_i   (axi_awlock),
    .axi_awcache_i  (axi_awcache),
    .axi_awprot_i   (axi_awprot),
    .axi_awsnoop_i  (axi_awsnoop),
    .axi_awdomain_i (axi_awdomain),
    .axi_awbar_i    (axi_awbar),
    .axi_wvalid_i   (axi_wvalid),
    .axi_wstrb_i    (axi_wstrb),
    .axi_wlast_i    (axi_wlast),
    .axi_bready_i   (axi_bready),
    .axi_wack_i     (axi_wack),
    .axi_arvalid_i  (axi_arvalid),
    .axi_arid_i     (axi_arid),
    .axi_araddr_i   (axi_araddr),
    .axi_arlen_i    (axi_arlen),
    .axi_arsize_i   (axi_arsize),
    .axi_arburst_i  (axi_arburst),
    .axi_arlock_i   (axi_arlock),
    .axi_arcache_i  (axi_arcache),
    .axi_arprot_i   (axi_arprot),
    .axi_arsnoop_i  (axi_arsnoop),
    .axi_ardomain_i (axi_ardomain),
    .axi_arbar_i    (axi_arbar),
    .axi_rready_i   (axi_rready),
    .axi_rack_i     (axi_rack),
    .ace_acready_i  (ace_acready),
    .ace_crvalid_i  (ace_crvalid),
    .ace_crresp_i   (ace_crresp),
    .ace_cdvalid_i  (ace_cdvalid),
    .ace_cdlast_i   (ace_cdlast),
    .axi_wdata_i    (axi_wdata),
    .ace_cddata_i   (ace_cddata),
    .errors_o       (x_errors),
    .samples_o      (x_samples)
  );

  // ==========================================================================
  // IMAGE AND EXPECTED MEMORY
  // ==========================================================================
  // The expected memory is the loaded image with every byte that Spike
  // stored up to its tohost write.
  logic [7:0]      expected [longint unsigned];
  longint unsigned tohost;

  function automatic bit load_expected();
    int              fd;
    longint unsigned address;
    logic [7:0]      value;
    int unsigned     count = 0;
    fd = $fopen(stores_path, "r");
    if (fd == 0) begin
      $display("TB: cannot open %s", stores_path);
      return 0;
    end
    foreach (enc_tb_pkg::memory[a]) begin
      expected[a] = enc_tb_pkg::memory[a];
    end
    while (!$feof(fd)) begin
      automatic int fields = $fscanf(fd, "%h %h\n", address, value);
      if (fields == 2) begin
        expected[address] = value;
        count++;
      end else if (fields > 0) begin
        $display("TB: unparsed line %0d in %s", count + 1, stores_path);
        $fclose(fd);
        return 0;
      end else begin
        break;
      end
    end
    $fclose(fd);
    $display("TB: %0d bytes stored by the reference", count);
    return count != 0;
  endfunction

  function automatic bit load_image();
    if (!enc_tb_pkg::load_elf(elf_path)) begin
      return 0;
    end
    tohost = enc_tb_pkg::symbol("tohost");
    if (tohost == '1 || enc_tb_pkg::symbol("enc_dispatch_mode") == '1) begin
      $display("TB: %s lacks tohost or enc_dispatch_mode", elf_path);
      return 0;
    end
    enc_tb_pkg::mem_write_dword(enc_tb_pkg::symbol("enc_dispatch_mode"), 64'd0);
    return 1;
  endfunction

  // Every address of the image, of the reference's stores and of the core's
  // writes, compared byte by byte. Bytes never written read as zero.
  function automatic int unsigned compare_memory();
    int unsigned mismatches = 0;
    logic [7:0]  seen;
    logic [7:0]  wanted;
    longint unsigned addresses [$];
    foreach (expected[a]) begin
      addresses.push_back(a);
    end
    foreach (enc_tb_pkg::memory[a]) begin
      if (!expected.exists(a)) begin
        addresses.push_back(a);
      end
    end
    foreach (addresses[i]) begin
      seen   = enc_tb_pkg::mem_read(addresses[i]);
      wanted = expected.exists(addresses[i]) ? expected[addresses[i]] : 8'h00;
      if (seen !== wanted) begin
        mismatches++;
        if (mismatches <= 20) begin
          $display("MISMATCH memory %h holds %h, expected %h", addresses[i], seen, wanted);
        end
      end
    end
    $display("RESULT memory bytes compared %0d, mismatches %0d", addresses.size(), mismatches);
    return mismatches;
  endfunction

  task automatic finish(bit pass, string reason);
    $display("TB: %s at cycle %0d", reason, cycle);
    $display("RESULT control outputs sampled in %0d cycles, unknown %0d times", x_samples,
             x_errors);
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
  // Reset ends 2 time units after a rising edge, so the checker's first
  // sample shows what the L2 model takes at the first edge out of reset.
  initial begin
    rst_n = 1'b0;
    cycle = 0;
    #1;
    if (!load_image() || (check_cycles == 0 && !load_expected())) begin
      finish(1'b0, "cannot load the program or the reference's stores");
    end
    $display("TB: %s, tohost at %h", elf_path, tohost);
    repeat (RESET_CYCLES) @(posedge clk);
    #2;
    rst_n = 1'b1;
  end

  // ==========================================================================
  // END OF THE RESET CHECK
  // ==========================================================================
  // The program is loaded so that fetch and the D-cache see real traffic in
  // the window after reset.
  initial begin
    wait (check_cycles != 0 && x_samples == check_cycles);
    @(posedge clk);
    $display("RESULT L2 errors %0d", l2_errors);
    finish(x_errors == 0 && l2_errors == 0,
           (x_errors != 0) ? "unknown value on a control output after reset"
           : (l2_errors != 0) ? "L2 protocol error"
           : "every control output known after reset");
  end

  // ==========================================================================
  // END OF PROGRAM
  // ==========================================================================
  // The core keeps tohost in its D-cache, so the line is read back with
  // CleanShared every POLL_CYCLES. Once tohost is written every line granted
  // unique is flushed with CleanInvalid, and memory is compared when the bus
  // has been idle for QUIET_CYCLES.
  typedef enum logic [1:0] {
    END_RUNNING,
    END_FLUSHING,
    END_COMPARED
  } end_state_e;

  end_state_e      end_state;
  longint unsigned run_cycles;
  int unsigned     quiet;

  always @(posedge clk) begin
    if (!rst_n) begin
      end_state  <= END_RUNNING;
      run_cycles <= 0;
      quiet      <= 0;
    end else begin
      run_cycles <= run_cycles + 1;
      unique case (end_state)
        END_RUNNING: begin
          if (check_cycles != 0) begin
          end else if (enc_tb_pkg::mem_read_dword(tohost) != 0) begin
            $display("TB: tohost %h read back at cycle %0d after reset",
                     enc_tb_pkg::mem_read_dword(tohost), run_cycles);
            u_l2.ask_flush();
            end_state <= END_FLUSHING;
          end else if (run_cycles % POLL_CYCLES == 0 && u_l2.asked_done()) begin
            u_l2.ask_clean(tohost);
          end
        end
        END_FLUSHING: begin
          quiet <= (u_l2.asked_done() && l2_outstanding == 0) ? quiet + 1 : 0;
          if (quiet == QUIET_CYCLES) begin
            automatic int unsigned mismatches = compare_memory();
            end_state <= END_COMPARED;
            finish(mismatches == 0 && x_errors == 0 && l2_errors == 0
                   && enc_tb_pkg::mem_read_dword(tohost) == 1,
                   (mismatches != 0) ? "final memory differs from the reference"
                   : (x_errors != 0) ? "unknown value on a control output"
                   : (l2_errors != 0) ? "L2 protocol error"
                   : (enc_tb_pkg::mem_read_dword(tohost) != 1) ? "program failed"
                   : "memory matches the reference");
          end
        end
        default: begin
        end
      endcase
      if (cycle >= max_cycles) begin
        finish(1'b0, "cycle watchdog expired");
      end
    end
  end

endmodule

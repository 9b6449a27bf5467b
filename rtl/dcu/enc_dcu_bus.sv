// AXI and ACE master of the data cache: misses, write-backs, snoops and I/O accesses.
module enc_dcu_bus
  import enc_pkg::*;
  import enc_dcu_pkg::*;
(
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  logic                               walk_done_i,

  // Misses and fills, with the line pipe
  input  logic                               alloc_valid_i,
  input  line_addr_t                         alloc_line_i,
  input  miss_kind_e                         alloc_kind_i,
  output logic                               alloc_free_o,
  output logic [MSHR_ID_W-1:0]               alloc_id_o,
  output logic [NUM_MSHR-1:0]                mshr_valid_o,
  output line_addr_t [NUM_MSHR-1:0]          mshr_line_o,
  output logic                               fill_req_o,
  output logic [MSHR_ID_W-1:0]               fill_id_o,
  output line_addr_t                         fill_line_o,
  output miss_kind_e                         fill_kind_o,
  output logic                               fill_err_o,
  output logic                               fill_shared_o,
  output logic                               fill_dirty_o,
  input  logic                               fill_take_i,
  input  logic [MSHR_ID_W-1:0]               fill_read_id_i,
  output logic [LINE_BITS-1:0]               fill_read_data_o,
  input  logic                               fill_done_i,
  input  logic                               fill_reissue_i,
  input  logic [MSHR_ID_W-1:0]               fill_done_id_i,
  input  logic                               iline_miss_i,
  input  logic                               iline_miss_buf_i,
  input  line_addr_t                         iline_miss_line_i,
  output logic [1:0]                         iline_busy_o,
  input  logic                               r_open_i,
  output iline_resp_t                        iline_resp_o,

  // Evictions
  input  logic                               evb_push_i,
  input  line_addr_t                         evb_line_i,
  input  logic [LINE_BITS-1:0]               evb_data_i,
  output logic                               evb_free_o,
  output logic                               wb_error_o,
  output line_addr_t                         wb_error_line_o,

  // Snoops, with the line pipe and the atomics
  input  logic                               reserved_i,
  input  line_addr_t                         reserved_line_i,
  input  logic                               lock_i,
  input  line_addr_t                         lock_line_i,
  input  logic                               lp_idle_i,
  output logic                               snoop_take_o,
  output line_addr_t                         snoop_line_o,
  input  logic                               lp1_snoop_i,
  input  logic                               hit_i,
  input  mesi_e                              hit_state_i,
  output logic                               snoop_state_we_o,
  output mesi_e                              snoop_state_o,
  output logic                               snoop_bank_read_o,
  input  logic [DC_BANKS-1:0][XLEN-1:0]      bank_rdata_i,

  // I/O accesses of the LSU
  input  io_req_t                            io_req_i,
  output logic                               io_ready_o,
  output io_resp_t                           io_resp_o,

  // AXI4 with ACE
  output logic                               axi_awvalid_o,
  input  logic                               axi_awready_i,
  output logic [AXI_ID_W-1:0]                axi_awid_o,
  output logic [AXI_ADDR_W-1:0]              axi_awaddr_o,
  output logic [7:0]                         axi_awlen_o,
  output logic [2:0]                         axi_awsize_o,
  output logic [1:0]                         axi_awburst_o,
  output logic                               axi_awlock_o,
  output logic [3:0]                         axi_awcache_o,
  output logic [2:0]                         axi_awprot_o,
  output logic [2:0]                         axi_awsnoop_o,
  output logic [1:0]                         axi_awdomain_o,
  output logic [1:0]                         axi_awbar_o,
  output logic                               axi_wvalid_o,
  input  logic                               axi_wready_i,
  output logic [AXI_DATA_W-1:0]              axi_wdata_o,
  output logic [AXI_STRB_W-1:0]              axi_wstrb_o,
  output logic                               axi_wlast_o,
  input  logic                               axi_bvalid_i,
  output logic                               axi_bready_o,
  input  logic [AXI_ID_W-1:0]                axi_bid_i,
  input  logic [1:0]                         axi_bresp_i,
  output logic                               axi_wack_o,
  output logic                               axi_arvalid_o,
  input  logic                               axi_arready_i,
  output logic [AXI_ID_W-1:0]                axi_arid_o,
  output logic [AXI_ADDR_W-1:0]              axi_araddr_o,
  output logic [7:0]                         axi_arlen_o,
  output logic [2:0]                         axi_arsize_o,
  output logic [1:0]                         axi_arburst_o,
  output logic                               axi_arlock_o,
  output logic [3:0]                         axi_arcache_o,
  output logic [2:0]                         axi_arprot_o,
  output logic [3:0]                         axi_arsnoop_o,
  output logic [1:0]                         axi_ardomain_o,
  output logic [1:0]                         axi_arbar_o,
  input  logic                               axi_rvalid_i,
  output logic                               axi_rready_o,
  input  logic [AXI_ID_W-1:0]                axi_rid_i,
  input  logic [AXI_DATA_W-1:0]              axi_rdata_i,
  input  logic [3:0]                         axi_rresp_i,
  input  logic                               axi_rlast_i,
  output logic                               axi_rack_o,
  input  logic                               ace_acvalid_i,
  output logic                               ace_acready_o,
  input  logic [AXI_ADDR_W-1:0]              ace_acaddr_i,
  input  logic [3:0]                         ace_acsnoop_i,
  input  logic [2:0]                         ace_acprot_i,
  output logic                               ace_crvalid_o,
  input  logic                               ace_crready_i,
  output logic [4:0]                         ace_crresp_o,
  output logic                               ace_cdvalid_o,
  input  logic                               ace_cdready_i,
  output logic [AXI_DATA_W-1:0]              ace_cddata_o,
  output logic                               ace_cdlast_o
);

  logic [NUM_MSHR-1:0]        mshr_valid;
  logic [NUM_MSHR-1:0]        mshr_arrived;
  line_addr_t [NUM_MSHR-1:0]  mshr_line;
  logic [NUM_EVB-1:0]         evb_valid;
  logic [NUM_EVB-1:0]         evb_live;
  line_addr_t [NUM_EVB-1:0]   evb_line;
  logic [LINE_BITS-1:0]       evb_rdata;
  logic                       snoop_evb_kill;
  logic [EVB_IDX_W-1:0]       snoop_evb_idx;
  logic [EVB_IDX_W-1:0]       snoop_evb_read_idx;
  logic                       io_read;
  logic                       io_write;
  paddr_t                     io_addr;
  logic [2:0]                 io_size;
  logic [AXI_DATA_W-1:0]      io_wdata;
  logic [AXI_STRB_W-1:0]      io_wstrb;
  logic                       io_r_valid;
  logic                       io_r_err;
  logic                       io_b_valid;
  logic                       io_b_err;

  assign mshr_valid_o = mshr_valid;
  assign mshr_line_o  = mshr_line;

  // ==========================================================================
  // MISSES AND WRITE-BACKS
  // ==========================================================================
  enc_dcu_mshr u_mshr (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .walk_done_i       (walk_done_i),
    .alloc_valid_i     (alloc_valid_i),
    .alloc_line_i      (alloc_line_i),
    .alloc_kind_i      (alloc_kind_i),
    .alloc_free_o      (alloc_free_o),
    .alloc_id_o        (alloc_id_o),
    .entry_valid_o     (mshr_valid),
    .entry_arrived_o   (mshr_arrived),
    .entry_line_o      (mshr_line),
    .fill_req_o        (fill_req_o),
    .fill_id_o         (fill_id_o),
    .fill_line_o       (fill_line_o),
    .fill_kind_o       (fill_kind_o),
    .fill_err_o        (fill_err_o),
    .fill_shared_o     (fill_shared_o),
    .fill_dirty_o      (fill_dirty_o),
    .fill_take_i       (fill_take_i),
    .fill_read_id_i    (fill_read_id_i),
    .fill_read_data_o  (fill_read_data_o),
    .fill_done_i       (fill_done_i),
    .fill_reissue_i    (fill_reissue_i),
    .fill_done_id_i    (fill_done_id_i),
    .evb_valid_i       (evb_valid),
    .evb_line_i        (evb_line),
    .iline_miss_i      (iline_miss_i),
    .iline_miss_buf_i  (iline_miss_buf_i),
    .iline_miss_line_i (iline_miss_line_i),
    .iline_busy_o      (iline_busy_o),
    .r_open_i          (r_open_i),
    .iline_resp_o      (iline_resp_o),
    .io_read_i         (io_read),
    .io_addr_i         (io_addr),
    .io_size_i         (io_size),
    .io_r_valid_o      (io_r_valid),
    .io_r_err_o        (io_r_err),
    .axi_arvalid_o     (axi_arvalid_o),
    .axi_arready_i     (axi_arready_i),
    .axi_arid_o        (axi_arid_o),
    .axi_araddr_o      (axi_araddr_o),
    .axi_arsnoop_o     (axi_arsnoop_o),
    .axi_arlen_o       (axi_arlen_o),
    .axi_arsize_o      (axi_arsize_o),
    .axi_arcache_o     (axi_arcache_o),
    .axi_ardomain_o    (axi_ardomain_o),
    .axi_rvalid_i      (axi_rvalid_i),
    .axi_rready_o      (axi_rready_o),
    .axi_rid_i         (axi_rid_i),
    .axi_rdata_i       (axi_rdata_i),
    .axi_rresp_i       (axi_rresp_i),
    .axi_rlast_i       (axi_rlast_i),
    .axi_rack_o        (axi_rack_o)
  );

  enc_dcu_evict u_evict (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .walk_done_i     (walk_done_i),
    .push_i          (evb_push_i),
    .push_line_i     (evb_line_i),
    .push_data_i     (evb_data_i),
    .free_o          (evb_free_o),
    .entry_valid_o   (evb_valid),
    .entry_live_o    (evb_live),
    .entry_line_o    (evb_line),
    .kill_i          (snoop_evb_kill),
    .kill_idx_i      (snoop_evb_idx),
    .read_idx_i      (snoop_evb_read_idx),
    .read_data_o     (evb_rdata),
    .wb_error_o      (wb_error_o),
    .wb_error_line_o (wb_error_line_o),
    .io_write_i      (io_write),
    .io_addr_i       (io_addr),
    .io_size_i       (io_size),
    .io_wdata_i      (io_wdata),
    .io_wstrb_i      (io_wstrb),
    .io_b_valid_o    (io_b_valid),
    .io_b_err_o      (io_b_err),
    .axi_awvalid_o   (axi_awvalid_o),
    .axi_awready_i   (axi_awready_i),
    .axi_awid_o      (axi_awid_o),
    .axi_awaddr_o    (axi_awaddr_o),
    .axi_awlen_o     (axi_awlen_o),
    .axi_awsize_o    (axi_awsize_o),
    .axi_awcache_o   (axi_awcache_o),
    .axi_awsnoop_o   (axi_awsnoop_o),
    .axi_awdomain_o  (axi_awdomain_o),
    .axi_wvalid_o    (axi_wvalid_o),
    .axi_wready_i    (axi_wready_i),
    .axi_wdata_o     (axi_wdata_o),
    .axi_wstrb_o     (axi_wstrb_o),
    .axi_wlast_o     (axi_wlast_o),
    .axi_bvalid_i    (axi_bvalid_i),
    .axi_bready_o    (axi_bready_o),
    .axi_bid_i       (axi_bid_i),
    .axi_bresp_i     (axi_bresp_i),
    .axi_wack_o      (axi_wack_o)
  );

  // ==========================================================================
  // SNOOPS
  // ==========================================================================
  enc_dcu_snoop u_snoop (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .walk_done_i     (walk_done_i),
    .ace_acvalid_i   (ace_acvalid_i),
    .ace_acready_o   (ace_acready_o),
    .ace_acaddr_i    (ace_acaddr_i),
    .ace_acsnoop_i   (ace_acsnoop_i),
    .ace_crvalid_o   (ace_crvalid_o),
    .ace_crready_i   (ace_crready_i),
    .ace_crresp_o    (ace_crresp_o),
    .ace_cdvalid_o   (ace_cdvalid_o),
    .ace_cdready_i   (ace_cdready_i),
    .ace_cddata_o    (ace_cddata_o),
    .ace_cdlast_o    (ace_cdlast_o),
    .mshr_valid_i    (mshr_valid),
    .mshr_arrived_i  (mshr_arrived),
    .mshr_line_i     (mshr_line),
    .reserved_i      (reserved_i),
    .reserved_line_i (reserved_line_i),
    .lock_i          (lock_i),
    .lock_line_i     (lock_line_i),
    .lp_idle_i       (lp_idle_i),
    .take_o          (snoop_take_o),
    .line_o          (snoop_line_o),
    .lp1_snoop_i     (lp1_snoop_i),
    .hit_i           (hit_i),
    .hit_state_i     (hit_state_i),
    .evb_valid_i     (evb_valid),
    .evb_live_i      (evb_live),
    .evb_line_i      (evb_line),
    .state_we_o      (snoop_state_we_o),
    .state_o         (snoop_state_o),
    .bank_read_o     (snoop_bank_read_o),
    .evb_kill_o      (snoop_evb_kill),
    .evb_idx_o       (snoop_evb_idx),
    .evb_read_idx_o  (snoop_evb_read_idx),
    .bank_rdata_i    (bank_rdata_i),
    .evb_rdata_i     (evb_rdata)
  );

  // ==========================================================================
  // I/O ACCESSES
  // ==========================================================================
  enc_dcu_io u_io (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .walk_done_i (walk_done_i),
    .req_i       (io_req_i),
    .ready_o     (io_ready_o),
    .resp_o      (io_resp_o),
    .read_o      (io_read),
    .write_o     (io_write),
    .addr_o      (io_addr),
    .size_o      (io_size),
    .wdata_o     (io_wdata),
    .wstrb_o     (io_wstrb),
    .r_valid_i   (io_r_valid),
    .r_err_i     (io_r_err),
    .r_data_i    (axi_rdata_i),
    .b_valid_i   (io_b_valid),
    .b_err_i     (io_b_err)
  );

  // ==========================================================================
  // FIXED AXI ATTRIBUTES
  // ==========================================================================
  assign axi_arburst_o  = BURST_INCR;
  assign axi_arlock_o   = 1'b0;
  assign axi_arprot_o   = 3'b000;
  assign axi_arbar_o    = BAR_NORMAL;
  assign axi_awburst_o  = BURST_INCR;
  assign axi_awlock_o   = 1'b0;
  assign axi_awprot_o   = 3'b000;
  assign axi_awbar_o    = BAR_NORMAL;

  // Snoops carry no protection check, so ACPROT is not used
  logic unused_acprot;
  assign unused_acprot = ^ace_acprot_i;

endmodule

// Real D-cache and AXI memory behind the LSU testbench, in place of the behavioural cache.
module lsu_dcu_system
  import enc_pkg::*;
(
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  dc_req_a0_t    [NUM_LS_PIPES-1:0]   lsu_dcu_req_i,
  input  dc_tag_a2_t    [NUM_LS_PIPES-1:0]   lsu_dcu_tag_i,
  output dc_resp_a2_t   [NUM_LS_PIPES-1:0]   dcu_lsu_resp_o,
  input  dc_miss_req_t  [NUM_LS_PIPES-1:0]   lsu_dcu_miss_i,
  output dc_miss_resp_t [NUM_LS_PIPES-1:0]   dcu_lsu_miss_o,
  output line_event_t                        dcu_lsu_event_o,
  input  drain_t                             lsu_dcu_drain_i,
  output logic                               dcu_lsu_drain_ready_o,
  input  own_req_t                           lsu_dcu_own_i,
  output logic                               dcu_lsu_own_ready_o
);

  // Counters and knobs the testbench reads from either cache
  int unsigned bank_rate;
  int unsigned refuse_rate;
  int unsigned snoop_rate;
  int unsigned shared_rate;
  int unsigned err_rate;
  bit          pred_by_set;
  int unsigned errors       = 0;
  int unsigned stale_drains = 0;
  int unsigned fills        = 0;
  int unsigned snoops       = 0;

  always @(posedge clk_i) begin
    if (dcu_lsu_event_o.valid && (dcu_lsu_event_o.kind == LINE_FILL)) begin
      fills++;
    end
    errors = u_memory.reads_behind_writes;
  end

  final begin
    $display("tb: re-reads of written-back lines %0d, of them ahead of the write response %0d",
             u_memory.rereads, u_memory.reads_behind_writes);
  end

  logic                    awvalid;
  logic                    awready;
  logic [AXI_ID_W-1:0]     awid;
  logic [AXI_ADDR_W-1:0]   awaddr;
  logic [7:0]              awlen;
  logic                    wvalid;
  logic                    wready;
  logic [AXI_DATA_W-1:0]   wdata;
  logic [AXI_STRB_W-1:0]   wstrb;
  logic                    wlast;
  logic                    bvalid;
  logic                    bready;
  logic [AXI_ID_W-1:0]     bid;
  logic                    arvalid;
  logic                    arready;
  logic [AXI_ID_W-1:0]     arid;
  logic [AXI_ADDR_W-1:0]   araddr;
  logic [7:0]              arlen;
  logic                    rvalid;
  logic                    rready;
  logic [AXI_ID_W-1:0]     rid;
  logic [AXI_DATA_W-1:0]   rdata;
  logic                    rlast;

  enc_dcu u_dcu (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .lsu_dcu_req_i          (lsu_dcu_req_i),
    .lsu_dcu_tag_i          (lsu_dcu_tag_i),
    .dcu_lsu_resp_o         (dcu_lsu_resp_o),
    .lsu_dcu_miss_i         (lsu_dcu_miss_i),
    .dcu_lsu_miss_o         (dcu_lsu_miss_o),
    .dcu_lsu_event_o        (dcu_lsu_event_o),
    .lsu_dcu_drain_i        (lsu_dcu_drain_i),
    .dcu_lsu_drain_ready_o  (dcu_lsu_drain_ready_o),
    .lsu_dcu_own_i          (lsu_dcu_own_i),
    .dcu_lsu_own_ready_o    (dcu_lsu_own_ready_o),
    .lsu_dcu_io_i           ('0),
    .dcu_lsu_io_ready_o     (),
    .dcu_lsu_io_resp_o      (),
    .lsu_dcu_atomic_i       ('0),
    .dcu_lsu_atomic_ready_o (),
    .dcu_lsu_atomic_resp_o  (),
    .ifu_dcu_iline_i        ('0),
    .dcu_ifu_iline_ready_o  (),
    .dcu_ifu_iline_o        (),
    .axi_awvalid_o          (awvalid),
    .axi_awready_i          (awready),
    .axi_awid_o             (awid),
    .axi_awaddr_o           (awaddr),
    .axi_awlen_o            (awlen),
    .axi_awsize_o           (),
    .axi_awburst_o          (),
    .axi_awlock_o           (),
    .axi_awcache_o          (),
    .axi_awprot_o           (),
    .axi_awsnoop_o          (),
    .axi_awdomain_o         (),
    .axi_awbar_o            (),
    .axi_wvalid_o           (wvalid),
    .axi_wready_i           (wready),
    .axi_wdata_o            (wdata),
    .axi_wstrb_o            (wstrb),
    .axi_wlast_o            (wlast),
    .axi_bvalid_i           (bvalid),
    .axi_bready_o           (bready),
    .axi_bid_i              (bid),
    .axi_bresp_i            (2'b00),
    .axi_wack_o             (),
    .axi_arvalid_o          (arvalid),
    .axi_arready_i          (arready),
    .axi_arid_o             (arid),
    .axi_araddr_o           (araddr),
    .axi_arlen_o            (arlen),
    .axi_arsize_o           (),
    .axi_arburst_o          (),
    .axi_arlock_o           (),
    .axi_arcache_o          (),
    .axi_arprot_o           (),
    .axi_arsnoop_o          (),
    .axi_ardomain_o         (),
    .axi_arbar_o            (),
    .axi_rvalid_i           (rvalid),
    .axi_rready_o           (rready),
    .axi_rid_i              (rid),
    .axi_rdata_i            (rdata),
    .axi_rresp_i            (4'b0000),
    .axi_rlast_i            (rlast),
    .axi_rack_o             (),
    .ace_acvalid_i          (1'b0),
    .ace_acready_o          (),
    .ace_acaddr_i           ('0),
    .ace_acsnoop_i          ('0),
    .ace_acprot_i           ('0),
    .ace_crvalid_o          (),
    .ace_crready_i          (1'b1),
    .ace_crresp_o           (),
    .ace_cdvalid_o          (),
    .ace_cdready_i          (1'b1),
    .ace_cddata_o           (),
    .ace_cdlast_o           ()
  );

  lsu_axi_memory u_memory (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .awvalid_i (awvalid),
    .awready_o (awready),
    .awid_i    (awid),
    .awaddr_i  (awaddr),
    .awlen_i   (awlen),
    .wvalid_i  (wvalid),
    .wready_o  (wready),
    .wdata_i   (wdata),
    .wstrb_i   (wstrb),
    .wlast_i   (wlast),
    .bvalid_o  (bvalid),
    .bready_i  (bready),
    .bid_o     (bid),
    .arvalid_i (arvalid),
    .arready_o (arready),
    .arid_i    (arid),
    .araddr_i  (araddr),
    .arlen_i   (arlen),
    .rvalid_o  (rvalid),
    .rready_i  (rready),
    .rid_o     (rid),
    .rdata_o   (rdata),
    .rlast_o   (rlast)
  );

endmodule

// Data cache: load pipes, line pipe, line states and the AXI/ACE master.
module enc_dcu
  import enc_pkg::*;
  import enc_dcu_pkg::*;
(
  input  logic                               clk_i,
  input  logic                               rst_ni,

  // LSU
  input  dc_req_a0_t    [NUM_LS_PIPES-1:0]   lsu_dcu_req_i,
  input  dc_tag_a2_t    [NUM_LS_PIPES-1:0]   lsu_dcu_tag_i,
  output dc_resp_a2_t   [NUM_LS_PIPES-1:0]   dcu_lsu_resp_o,
  input  dc_miss_req_t  [NUM_LS_PIPES-1:0]   lsu_dcu_miss_i,
  output dc_miss_resp_t [NUM_LS_PIPES-1:0]   dcu_lsu_miss_o,
  output line_event_t                        dcu_lsu_event_o,
  input  drain_t                             lsu_dcu_drain_i,
  output logic                               dcu_lsu_drain_ready_o,
  input  own_req_t                           lsu_dcu_own_i,
  output logic                               dcu_lsu_own_ready_o,
  input  io_req_t                            lsu_dcu_io_i,
  output logic                               dcu_lsu_io_ready_o,
  output io_resp_t                           dcu_lsu_io_resp_o,
  input  atomic_req_t                        lsu_dcu_atomic_i,
  output logic                               dcu_lsu_atomic_ready_o,
  output atomic_resp_t                       dcu_lsu_atomic_resp_o,

  // IFU
  input  iline_req_t                         ifu_dcu_iline_i,
  output logic                               dcu_ifu_iline_ready_o,
  output iline_resp_t                        dcu_ifu_iline_o,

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
  output logic                               ace_cdlast_o,

  // Bus error record
  output bus_err_t                           dcu_gct_bus_err_o
);

  localparam int unsigned PIPES = NUM_LS_PIPES;

  // ==========================================================================
  // DECLARATIONS
  // ==========================================================================
  // Reset walk
  logic                                     walk_active_q;
  logic [DC_SET_W-1:0]                      walk_set_q;
  logic                                     walk_done;

  // Line states and replacement
  mesi_e [DC_SETS-1:0][DC_WAYS-1:0]         state_q;
  logic  [DC_SETS-1:0][PLRU_W-1:0]          plru_q;

  // Arrays
  /* verilator lint_off UNUSEDSIGNAL */  // read by the checker only
  logic [PIPES-1:0]                         tag_we;
  logic [PIPES-1:0][DC_SET_W-1:0]           tag_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TAG_ROW_W-1:0]                     tag_wdata;
  logic [PIPES-1:0][TAG_ROW_W-1:0]          tag_rdata;
  logic [DC_BANKS-1:0][XLEN-1:0]            bank_rdata;

  // Line pipe
  line_stage_t                              lp0;
  line_stage_t                              lp1_q;
  logic                                     lp_idle;
  logic                                     lp0_take_snoop;
  logic                                     lp0_take_fill;
  logic                                     lp0_bank_use;
  logic                                     lp1_bank_use;
  logic                                     lp1_fill;
  mesi_e                                    lp1_fill_state;
  logic                                     lp1_hit;
  logic [DC_WAY_W-1:0]                      lp1_hit_way;
  mesi_e                                    lp1_hit_state;
  logic                                     lp1_read_line;
  logic                                     lp1_evict;
  logic [LINE_BITS-1:0]                     victim_data;
  line_addr_t                               victim_line;

  // MSHR interface
  logic                                     alloc_valid;
  line_addr_t                               alloc_line;
  miss_kind_e                               alloc_kind;
  logic                                     alloc_free;
  logic [MSHR_ID_W-1:0]                     alloc_id;
  logic [NUM_MSHR-1:0]                      mshr_valid;
  line_addr_t [NUM_MSHR-1:0]                mshr_line;
  logic                                     fill_req;
  logic [MSHR_ID_W-1:0]                     fill_id;
  line_addr_t                               fill_line;
  miss_kind_e                               fill_kind;
  logic                                     fill_err;
  logic                                     fill_shared;
  logic                                     fill_dirty;
  logic [LINE_BITS-1:0]                     fill_data;
  logic                                     fill_done;
  logic                                     fill_reissue;
  logic                                     lp1_upgrade;
  logic [1:0]                               iline_busy;
  logic                                     iline_miss;
  iline_resp_t                              iline_bus_resp;

  // Eviction buffer interface
  logic                                     evb_push;
  logic                                     evb_free;
  logic                                     wb_error;
  line_addr_t                               wb_error_line;

  logic                                     r_open;

  // Load pipes
  logic [PIPES-1:0]                         a2_hit;
  logic [PIPES-1:0][DC_WAY_W-1:0]           a2_way;
  logic [PIPES-1:0][DC_SET_W-1:0]           a2_set;
  logic [PIPES-1:0][SETPRED_HASH_W-1:0]     a2_hash;
  logic [PIPES-1:0]                         a3_stale;
  logic [PIPES-1:0]                         a3_shared;
  logic [PIPES-1:0]                         a0_tag_grant;
  logic [PIPES-1:0]                         a0_bank_grant;
  logic [PIPES-1:0][DC_WAY_W-1:0]           a0_pred_way;

  // Atomics
  logic                                     atomic_need_line;
  logic                                     atomic_bank_read;
  logic                                     atomic_bank_write;
  logic [ROW_W-1:0]                         atomic_row;
  logic [DC_BANK_W-1:0]                     atomic_bank;
  logic [DW_BYTES-1:0]                      atomic_mask;
  logic [XLEN-1:0]                          atomic_wdata;
  logic                                     lock_valid;
  logic [DC_SET_W-1:0]                      lock_set;
  logic [DC_WAY_W-1:0]                      lock_way;
  line_addr_t                               lock_line;
  logic                                     reserved;
  line_addr_t                               reserved_line;

  // Snoops
  line_addr_t                               snoop_line;
  logic                                     snoop_state_we;
  mesi_e                                    snoop_state;
  logic                                     snoop_bank_read;

  // Drain and line events
  line_event_t                              event_q;
  logic [DC_SET_W-1:0]                      drain_set;
  logic                                     drain_owned;
  logic                                     drain_fire;
  logic                                     drain_mark;

  // ==========================================================================
  // RESET WALK
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b1;
      walk_set_q    <= '0;
    end else if (walk_active_q) begin
      walk_set_q <= walk_set_q + 1'b1;
      if (walk_set_q == DC_SET_W'(DC_SETS - 1)) begin
        walk_active_q <= 1'b0;
      end
    end
  end

  assign walk_done = !walk_active_q;

  // ==========================================================================
  // LINE PIPE
  // ==========================================================================
  enc_dcu_line u_line (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .walk_active_i      (walk_active_q),
    .walk_done_i        (walk_done),
    .state_i            (state_q),
    .plru_i             (plru_q),
    .tag_rdata_i        (tag_rdata[0]),
    .bank_rdata_i       (bank_rdata),
    .tag_wdata_o        (tag_wdata),
    .fill_req_i         (fill_req),
    .fill_id_i          (fill_id),
    .fill_line_i        (fill_line),
    .fill_kind_i        (fill_kind),
    .fill_err_i         (fill_err),
    .fill_shared_i      (fill_shared),
    .fill_dirty_i       (fill_dirty),
    .snoop_take_i       (lp0_take_snoop),
    .snoop_line_i       (snoop_line),
    .own_i              (lsu_dcu_own_i),
    .own_ready_o        (dcu_lsu_own_ready_o),
    .atomic_i           (lsu_dcu_atomic_i),
    .iline_i            (ifu_dcu_iline_i),
    .iline_ready_o      (dcu_ifu_iline_ready_o),
    .iline_o            (dcu_ifu_iline_o),
    .lp0_o              (lp0),
    .lp1_o              (lp1_q),
    .lp_idle_o          (lp_idle),
    .lp0_take_fill_o    (lp0_take_fill),
    .lp0_bank_use_o     (lp0_bank_use),
    .lp1_bank_use_o     (lp1_bank_use),
    .lp1_fill_o         (lp1_fill),
    .lp1_fill_state_o   (lp1_fill_state),
    .lp1_hit_o          (lp1_hit),
    .lp1_hit_way_o      (lp1_hit_way),
    .lp1_hit_state_o    (lp1_hit_state),
    .lp1_read_line_o    (lp1_read_line),
    .lp1_evict_o        (lp1_evict),
    .lock_valid_i       (lock_valid),
    .lock_set_i         (lock_set),
    .lock_way_i         (lock_way),
    .atomic_need_line_i (atomic_need_line),
    .snoop_state_we_i   (snoop_state_we),
    .snoop_state_i      (snoop_state),
    .snoop_bank_read_i  (snoop_bank_read),
    .drain_mark_i       (drain_mark),
    .drain_set_i        (drain_set),
    .drain_way_i        (lsu_dcu_drain_i.way),
    .mshr_valid_i       (mshr_valid),
    .mshr_line_i        (mshr_line),
    .alloc_free_i       (alloc_free),
    .alloc_id_i         (alloc_id),
    .alloc_valid_o      (alloc_valid),
    .alloc_line_o       (alloc_line),
    .alloc_kind_o       (alloc_kind),
    .miss_i             (lsu_dcu_miss_i),
    .a3_stale_i         (a3_stale),
    .a3_shared_i        (a3_shared),
    .miss_o             (dcu_lsu_miss_o),
    .fill_done_o        (fill_done),
    .fill_reissue_o     (fill_reissue),
    .lp1_upgrade_o      (lp1_upgrade),
    .iline_busy_i       (iline_busy),
    .iline_miss_o       (iline_miss),
    .r_open_o           (r_open),
    .iline_bus_resp_i   (iline_bus_resp),
    .evb_free_i         (evb_free),
    .evb_push_o         (evb_push),
    .victim_line_o      (victim_line),
    .victim_data_o      (victim_data),
    .event_o            (event_q),
    .wb_error_i         (wb_error),
    .wb_error_line_i    (wb_error_line),
    .bus_err_o          (dcu_gct_bus_err_o)
  );

  assign dcu_lsu_event_o = event_q;

  // ==========================================================================
  // ARRAYS AND STORE DRAIN
  // ==========================================================================
  assign drain_set   = lsu_dcu_drain_i.paddr[LINE_OFF_W +: DC_SET_W];
  assign drain_owned = state_q[drain_set][lsu_dcu_drain_i.way] inside {MESI_E, MESI_M};

  enc_dcu_array u_array (
    .clk_i           (clk_i),
    .walk_active_i   (walk_active_q),
    .walk_set_i      (walk_set_q),
    .req_i           (lsu_dcu_req_i),
    .pred_way_i      (a0_pred_way),
    .tag_grant_o     (a0_tag_grant),
    .bank_grant_o    (a0_bank_grant),
    .lp0_i           (lp0),
    .lp0_bank_use_i  (lp0_bank_use),
    .lp1_i           (lp1_q),
    .lp1_bank_use_i  (lp1_bank_use),
    .lp1_fill_i      (lp1_fill),
    .lp1_read_line_i (lp1_read_line),
    .lp1_hit_way_i   (lp1_hit_way),
    .tag_wdata_i     (tag_wdata),
    .fill_data_i     (fill_data),
    .event_i         (event_q),
    .atomic_read_i   (atomic_bank_read),
    .atomic_write_i  (atomic_bank_write),
    .atomic_row_i    (atomic_row),
    .atomic_bank_i   (atomic_bank),
    .atomic_mask_i   (atomic_mask),
    .atomic_wdata_i  (atomic_wdata),
    .drain_i         (lsu_dcu_drain_i),
    .drain_owned_i   (drain_owned),
    .drain_fire_o    (drain_fire),
    .drain_mark_o    (drain_mark),
    .tag_we_o        (tag_we),
    .tag_addr_o      (tag_addr),
    .tag_rdata_o     (tag_rdata),
    .bank_rdata_o    (bank_rdata)
  );

  assign dcu_lsu_drain_ready_o = drain_fire;

  // ==========================================================================
  // LOAD PIPES A1 TO A3
  // ==========================================================================
  for (genvar p = 0; p < PIPES; p++) begin : g_load
    enc_dcu_load u_load (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_i           (lsu_dcu_req_i[p]),
      .reject_i        (!a0_tag_grant[p] || !a0_bank_grant[p]),
      .pred_way_i      (a0_pred_way[p]),
      .tag_rdata_i     (tag_rdata[p]),
      .bank_rdata_i    (bank_rdata),
      .state_i         (state_q),
      .tag_write_i     (lp1_fill),
      .tag_write_set_i (lp1_q.set),
      .upgrade_i       (lp1_upgrade),
      .tag_i           (lsu_dcu_tag_i[p]),
      .resp_o          (dcu_lsu_resp_o[p]),
      .hit_o           (a2_hit[p]),
      .way_o           (a2_way[p]),
      .set_o           (a2_set[p]),
      .hash_o          (a2_hash[p]),
      .a3_stale_o      (a3_stale[p]),
      .a3_shared_o     (a3_shared[p])
    );
  end

  // ==========================================================================
  // LINE STATES, REPLACEMENT AND SET PREDICTOR
  // ==========================================================================
  enc_dcu_state u_state (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .req_i           (lsu_dcu_req_i),
    .resp_i          (dcu_lsu_resp_o),
    .pred_way_o      (a0_pred_way),
    .hit_i           (a2_hit),
    .way_i           (a2_way),
    .set_i           (a2_set),
    .hash_i          (a2_hash),
    .drain_mark_i    (drain_mark),
    .drain_set_i     (drain_set),
    .drain_way_i     (lsu_dcu_drain_i.way),
    .lp1_fill_i      (lp1_fill),
    .lp1_set_i       (lp1_q.set),
    .lp1_way_i       (lp1_q.way),
    .lp1_fill_state_i(lp1_fill_state),
    .lp1_upgrade_i   (lp1_upgrade),
    .lp1_hit_way_i   (lp1_hit_way),
    .atomic_write_i  (atomic_bank_write),
    .snoop_state_we_i(snoop_state_we),
    .snoop_state_i   (snoop_state),
    .state_o         (state_q),
    .plru_o          (plru_q)
  );

  // ==========================================================================
  // AXI AND ACE MASTER
  // ==========================================================================
  enc_dcu_bus u_bus (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .walk_done_i      (walk_done),
    .alloc_valid_i    (alloc_valid),
    .alloc_line_i     (alloc_line),
    .alloc_kind_i     (alloc_kind),
    .alloc_free_o     (alloc_free),
    .alloc_id_o       (alloc_id),
    .mshr_valid_o     (mshr_valid),
    .mshr_line_o      (mshr_line),
    .fill_req_o       (fill_req),
    .fill_id_o        (fill_id),
    .fill_line_o      (fill_line),
    .fill_kind_o      (fill_kind),
    .fill_err_o       (fill_err),
    .fill_shared_o    (fill_shared),
    .fill_dirty_o     (fill_dirty),
    .fill_take_i      (lp0_take_fill),
    .fill_read_id_i   (lp1_q.mshr),
    .fill_read_data_o (fill_data),
    .fill_done_i      (fill_done),
    .fill_reissue_i   (fill_reissue),
    .fill_done_id_i   (lp1_q.mshr),
    .iline_miss_i     (iline_miss),
    .iline_miss_buf_i (lp1_q.buf_id),
    .iline_miss_line_i(lp1_q.line),
    .iline_busy_o     (iline_busy),
    .r_open_i         (r_open),
    .iline_resp_o     (iline_bus_resp),
    .evb_push_i       (evb_push),
    .evb_line_i       (victim_line),
    .evb_data_i       (victim_data),
    .evb_free_o       (evb_free),
    .wb_error_o       (wb_error),
    .wb_error_line_o  (wb_error_line),
    .reserved_i       (reserved),
    .reserved_line_i  (reserved_line),
    .lock_i           (lock_valid),
    .lock_line_i      (lock_line),
    .lp_idle_i        (lp_idle),
    .snoop_take_o     (lp0_take_snoop),
    .snoop_line_o     (snoop_line),
    .lp1_snoop_i      (lp1_q.op == LP_SNOOP),
    .hit_i            (lp1_hit),
    .hit_state_i      (lp1_hit_state),
    .snoop_state_we_o (snoop_state_we),
    .snoop_state_o    (snoop_state),
    .snoop_bank_read_o(snoop_bank_read),
    .bank_rdata_i     (bank_rdata),
    .io_req_i         (lsu_dcu_io_i),
    .io_ready_o       (dcu_lsu_io_ready_o),
    .io_resp_o        (dcu_lsu_io_resp_o),
    .axi_awvalid_o    (axi_awvalid_o),
    .axi_awready_i    (axi_awready_i),
    .axi_awid_o       (axi_awid_o),
    .axi_awaddr_o     (axi_awaddr_o),
    .axi_awlen_o      (axi_awlen_o),
    .axi_awsize_o     (axi_awsize_o),
    .axi_awburst_o    (axi_awburst_o),
    .axi_awlock_o     (axi_awlock_o),
    .axi_awcache_o    (axi_awcache_o),
    .axi_awprot_o     (axi_awprot_o),
    .axi_awsnoop_o    (axi_awsnoop_o),
    .axi_awdomain_o   (axi_awdomain_o),
    .axi_awbar_o      (axi_awbar_o),
    .axi_wvalid_o     (axi_wvalid_o),
    .axi_wready_i     (axi_wready_i),
    .axi_wdata_o      (axi_wdata_o),
    .axi_wstrb_o      (axi_wstrb_o),
    .axi_wlast_o      (axi_wlast_o),
    .axi_bvalid_i     (axi_bvalid_i),
    .axi_bready_o     (axi_bready_o),
    .axi_bid_i        (axi_bid_i),
    .axi_bresp_i      (axi_bresp_i),
    .axi_wack_o       (axi_wack_o),
    .axi_arvalid_o    (axi_arvalid_o),
    .axi_arready_i    (axi_arready_i),
    .axi_arid_o       (axi_arid_o),
    .axi_araddr_o     (axi_araddr_o),
    .axi_arlen_o      (axi_arlen_o),
    .axi_arsize_o     (axi_arsize_o),
    .axi_arburst_o    (axi_arburst_o),
    .axi_arlock_o     (axi_arlock_o),
    .axi_arcache_o    (axi_arcache_o),
    .axi_arprot_o     (axi_arprot_o),
    .axi_arsnoop_o    (axi_arsnoop_o),
    .axi_ardomain_o   (axi_ardomain_o),
    .axi_arbar_o      (axi_arbar_o),
    .axi_rvalid_i     (axi_rvalid_i),
    .axi_rready_o     (axi_rready_o),
    .axi_rid_i        (axi_rid_i),
    .axi_rdata_i      (axi_rdata_i),
    .axi_rresp_i      (axi_rresp_i),
    .axi_rlast_i      (axi_rlast_i),
    .axi_rack_o       (axi_rack_o),
    .ace_acvalid_i    (ace_acvalid_i),
    .ace_acready_o    (ace_acready_o),
    .ace_acaddr_i     (ace_acaddr_i),
    .ace_acsnoop_i    (ace_acsnoop_i),
    .ace_acprot_i     (ace_acprot_i),
    .ace_crvalid_o    (ace_crvalid_o),
    .ace_crready_i    (ace_crready_i),
    .ace_crresp_o     (ace_crresp_o),
    .ace_cdvalid_o    (ace_cdvalid_o),
    .ace_cdready_i    (ace_cdready_i),
    .ace_cddata_o     (ace_cddata_o),
    .ace_cdlast_o     (ace_cdlast_o)
  );

  // ==========================================================================
  // ATOMICS
  // ==========================================================================
  enc_dcu_atomic u_atomic (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .req_i           (lsu_dcu_atomic_i),
    .ready_o         (dcu_lsu_atomic_ready_o),
    .resp_o          (dcu_lsu_atomic_resp_o),
    .lp1_atomic_i    (lp1_q.op == LP_ATOMIC),
    .hit_i           (lp1_hit),
    .hit_way_i       (lp1_hit_way),
    .hit_state_i     (lp1_hit_state),
    .need_line_o     (atomic_need_line),
    .bank_read_o     (atomic_bank_read),
    .bank_write_o    (atomic_bank_write),
    .bank_row_o      (atomic_row),
    .bank_o          (atomic_bank),
    .bank_mask_o     (atomic_mask),
    .bank_wdata_o    (atomic_wdata),
    .bank_rdata_i    (bank_rdata),
    .lock_valid_o    (lock_valid),
    .lock_set_o      (lock_set),
    .lock_way_o      (lock_way),
    .lock_line_o     (lock_line),
    .reserved_o      (reserved),
    .reserved_line_o (reserved_line),
    .snoop_take_i    (snoop_state_we && (snoop_state inside {MESI_S, MESI_I})),
    .snoop_line_i    (lp1_q.line),
    .evict_i         (lp1_evict),
    .evict_line_i    (victim_line),
    .fill_err_i      ((lp1_q.op == LP_FILL) && lp1_q.err),
    .fill_err_line_i (lp1_q.line)
  );

endmodule

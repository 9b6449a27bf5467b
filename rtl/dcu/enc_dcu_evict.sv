// Eviction buffer and the AW, W and B channels for write-backs.
module enc_dcu_evict
  import enc_pkg::*;
  import enc_dcu_pkg::*;
(
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic                                walk_done_i,

  // Dirty victims from the line pipe
  input  logic                                push_i,
  input  line_addr_t                          push_line_i,
  input  logic [LINE_BITS-1:0]                push_data_i,
  output logic                                free_o,

  // Entries seen by the miss hold and by snoops
  output logic [NUM_EVB-1:0]                  entry_valid_o,
  output logic [NUM_EVB-1:0]                  entry_live_o,
  output line_addr_t [NUM_EVB-1:0]            entry_line_o,
  input  logic                                kill_i,
  input  logic [EVB_IDX_W-1:0]                kill_idx_i,
  input  logic [EVB_IDX_W-1:0]                read_idx_i,
  output logic [LINE_BITS-1:0]                read_data_o,

  // WriteBack that met an error response
  output logic                                wb_error_o,
  output line_addr_t                          wb_error_line_o,

  // I/O writes, one at a time
  input  logic                                io_write_i,
  input  paddr_t                              io_addr_i,
  input  logic [2:0]                          io_size_i,
  input  logic [AXI_DATA_W-1:0]               io_wdata_i,
  input  logic [AXI_STRB_W-1:0]               io_wstrb_i,
  output logic                                io_b_valid_o,
  output logic                                io_b_err_o,

  // AW, W and B
  output logic                                axi_awvalid_o,
  input  logic                                axi_awready_i,
  output logic [AXI_ID_W-1:0]                 axi_awid_o,
  output logic [AXI_ADDR_W-1:0]               axi_awaddr_o,
  output logic [7:0]                          axi_awlen_o,
  output logic [2:0]                          axi_awsize_o,
  output logic [3:0]                          axi_awcache_o,
  output logic [2:0]                          axi_awsnoop_o,
  output logic [1:0]                          axi_awdomain_o,
  output logic                                axi_wvalid_o,
  input  logic                                axi_wready_i,
  output logic [AXI_DATA_W-1:0]               axi_wdata_o,
  output logic [AXI_STRB_W-1:0]               axi_wstrb_o,
  output logic                                axi_wlast_o,
  input  logic                                axi_bvalid_i,
  output logic                                axi_bready_o,
  input  logic [AXI_ID_W-1:0]                 axi_bid_i,
  input  logic [1:0]                          axi_bresp_i,
  output logic                                axi_wack_o
);

  // ==========================================================================
  // ENTRIES
  // ==========================================================================
  logic [NUM_EVB-1:0]                         valid_q;
  logic [NUM_EVB-1:0]                         live_q;     // still answers snoops
  logic [NUM_EVB-1:0]                         sent_q;
  line_addr_t [NUM_EVB-1:0]                   line_q;
  logic [NUM_EVB-1:0][LINE_BEATS-1:0][AXI_DATA_W-1:0] data_q;

  logic                                       push_free;
  logic [EVB_IDX_W-1:0]                       push_idx;

  always_comb begin
    push_free = 1'b0;
    push_idx  = '0;
    for (int e = NUM_EVB - 1; e >= 0; e--) begin
      if (!valid_q[e]) begin
        push_free = 1'b1;
        push_idx  = EVB_IDX_W'(e);
      end
    end
  end

  assign free_o        = push_free;
  assign entry_valid_o = valid_q;
  assign entry_live_o  = live_q;
  assign entry_line_o  = line_q;
  assign read_data_o   = data_q[read_idx_i];

  // ==========================================================================
  // AW CHANNEL
  // ==========================================================================
  // One burst is on W at a time, so W beats always follow AW order.
  logic                   w_busy_q;
  logic [EVB_IDX_W-1:0]   w_idx_q;
  logic [BEAT_W-1:0]      w_beat_q;
  logic                   aw_pick;
  logic [EVB_IDX_W-1:0]   aw_idx;
  logic                   aw_load;
  logic                   aw_pick_io;
  logic                   io_sent_q;
  logic                   w_io_q;

  assign aw_pick_io = io_write_i && !io_sent_q;

  always_comb begin
    aw_pick = 1'b0;
    aw_idx  = '0;
    for (int e = NUM_EVB - 1; e >= 0; e--) begin
      if (valid_q[e] && !sent_q[e]) begin
        aw_pick = 1'b1;
        aw_idx  = EVB_IDX_W'(e);
      end
    end
  end

  assign aw_load = walk_done_i && (aw_pick || aw_pick_io) && !axi_awvalid_o && !w_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_awvalid_o  <= 1'b0;
      axi_awid_o     <= '0;
      axi_awaddr_o   <= '0;
      axi_awlen_o    <= '0;
      axi_awsize_o   <= '0;
      axi_awcache_o  <= '0;
      axi_awsnoop_o  <= '0;
      axi_awdomain_o <= '0;
      w_busy_q       <= 1'b0;
      w_io_q         <= 1'b0;
      w_idx_q        <= '0;
      w_beat_q       <= '0;
      io_sent_q      <= 1'b0;
    end else begin
      if (!io_write_i) begin
        io_sent_q <= 1'b0;
      end
      if (aw_load && aw_pick_io) begin
        axi_awvalid_o  <= 1'b1;
        axi_awid_o     <= AXI_ID_IO;
        axi_awaddr_o   <= io_addr_i;
        axi_awlen_o    <= '0;
        axi_awsize_o   <= io_size_i;
        axi_awcache_o  <= CACHE_DEVICE;
        axi_awsnoop_o  <= AWSNOOP_WRITE_NO_SNOOP;
        axi_awdomain_o <= DOMAIN_SYSTEM;
        w_busy_q       <= 1'b1;
        w_io_q         <= 1'b1;
        w_beat_q       <= '0;
        io_sent_q      <= 1'b1;
      end else if (aw_load) begin
        axi_awvalid_o  <= 1'b1;
        axi_awid_o     <= AXI_ID_W'(aw_idx);
        axi_awaddr_o   <= {line_q[aw_idx], {LINE_OFF_W{1'b0}}};
        axi_awlen_o    <= LEN_LINE;
        axi_awsize_o   <= SIZE_BEAT;
        axi_awcache_o  <= CACHE_WRITE_BACK;
        axi_awsnoop_o  <= AWSNOOP_WRITE_BACK;
        axi_awdomain_o <= DOMAIN_INNER;
        w_busy_q       <= 1'b1;
        w_io_q         <= 1'b0;
        w_idx_q        <= aw_idx;
        w_beat_q       <= '0;
      end else if (axi_awvalid_o && axi_awready_i) begin
        axi_awvalid_o <= 1'b0;
      end

      if (axi_wvalid_o && axi_wready_i) begin
        w_beat_q <= w_beat_q + 1'b1;
        if (axi_wlast_o) begin
          w_busy_q <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // W CHANNEL
  // ==========================================================================
  assign axi_wvalid_o = w_busy_q;
  assign axi_wdata_o  = w_io_q ? io_wdata_i : data_q[w_idx_q][w_beat_q];
  assign axi_wstrb_o  = w_io_q ? io_wstrb_i : '1;
  assign axi_wlast_o  = w_io_q || (w_beat_q == BEAT_W'(LINE_BEATS - 1));

  // ==========================================================================
  // B CHANNEL
  // ==========================================================================
  logic b_fire;

  assign axi_bready_o = 1'b1;
  assign b_fire       = axi_bvalid_i && axi_bready_o;
  assign io_b_valid_o = b_fire && (axi_bid_i == AXI_ID_IO);
  assign io_b_err_o   = axi_bresp_i[RESP_ERROR];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q         <= '0;
      live_q          <= '0;
      sent_q          <= '0;
      line_q          <= '0;
      axi_wack_o      <= 1'b0;
      wb_error_o      <= 1'b0;
      wb_error_line_o <= '0;
    end else begin
      axi_wack_o <= b_fire;
      wb_error_o <= b_fire && (axi_bid_i < AXI_ID_W'(NUM_EVB)) && axi_bresp_i[RESP_ERROR];
      if (b_fire) begin
        wb_error_line_o <= line_q[axi_bid_i[EVB_IDX_W-1:0]];
      end

      if (kill_i) begin
        live_q[kill_idx_i] <= 1'b0;
      end

      if (aw_load && !aw_pick_io) begin
        sent_q[aw_idx] <= 1'b1;
      end

      if (b_fire && (axi_bid_i < AXI_ID_W'(NUM_EVB))) begin
        valid_q[axi_bid_i[EVB_IDX_W-1:0]] <= 1'b0;
        live_q[axi_bid_i[EVB_IDX_W-1:0]]  <= 1'b0;
        sent_q[axi_bid_i[EVB_IDX_W-1:0]]  <= 1'b0;
      end

      if (push_i && push_free) begin
        valid_q[push_idx] <= 1'b1;
        live_q[push_idx]  <= 1'b1;
        sent_q[push_idx]  <= 1'b0;
        line_q[push_idx]  <= push_line_i;
      end
    end
  end

  // Victim data is not reset
  always_ff @(posedge clk_i) begin
    if (push_i && push_free) begin
      data_q[push_idx] <= push_data_i;
    end
  end

endmodule

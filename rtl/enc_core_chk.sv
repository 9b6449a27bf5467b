// AXI4 and ACE handshake checks at the core boundary.
module enc_core_chk
  import enc_pkg::*;
(
  input logic                  clk_i,
  // Sampled on the clock by a_quiet_in_reset as well as used asynchronously
  /* verilator lint_off SYNCASYNCNET */
  input logic                  rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  input logic                  axi_awvalid_o,
  input logic                  axi_awready_i,
  input logic [AXI_ID_W-1:0]   axi_awid_o,
  input logic [AXI_ADDR_W-1:0] axi_awaddr_o,
  input logic [7:0]            axi_awlen_o,
  input logic [2:0]            axi_awsize_o,
  input logic [1:0]            axi_awburst_o,
  input logic                  axi_awlock_o,
  input logic [3:0]            axi_awcache_o,
  input logic [2:0]            axi_awprot_o,
  input logic [2:0]            axi_awsnoop_o,
  input logic [1:0]            axi_awdomain_o,
  input logic [1:0]            axi_awbar_o,

  input logic                  axi_wvalid_o,
  input logic                  axi_wready_i,
  input logic [AXI_DATA_W-1:0] axi_wdata_o,
  input logic [AXI_STRB_W-1:0] axi_wstrb_o,
  input logic                  axi_wlast_o,

  input logic                  axi_bvalid_i,
  input logic                  axi_bready_o,
  input logic [AXI_ID_W-1:0]   axi_bid_i,
  input logic [1:0]            axi_bresp_i,
  input logic                  axi_wack_o,

  input logic                  axi_arvalid_o,
  input logic                  axi_arready_i,
  input logic [AXI_ID_W-1:0]   axi_arid_o,
  input logic [AXI_ADDR_W-1:0] axi_araddr_o,
  input logic [7:0]            axi_arlen_o,
  input logic [2:0]            axi_arsize_o,
  input logic [1:0]            axi_arburst_o,
  input logic                  axi_arlock_o,
  input logic [3:0]            axi_arcache_o,
  input logic [2:0]            axi_arprot_o,
  input logic [3:0]            axi_arsnoop_o,
  input logic [1:0]            axi_ardomain_o,
  input logic [1:0]            axi_arbar_o,

  input logic                  axi_rvalid_i,
  input logic                  axi_rready_o,
  input logic [AXI_ID_W-1:0]   axi_rid_i,
  input logic [AXI_DATA_W-1:0] axi_rdata_i,
  input logic [3:0]            axi_rresp_i,
  input logic                  axi_rlast_i,
  input logic                  axi_rack_o,

  input logic                  ace_acvalid_i,
  input logic                  ace_acready_o,
  input logic [AXI_ADDR_W-1:0] ace_acaddr_i,
  input logic [3:0]            ace_acsnoop_i,
  input logic [2:0]            ace_acprot_i,

  input logic                  ace_crvalid_o,
  input logic                  ace_crready_i,
  input logic [4:0]            ace_crresp_o,

  input logic                  ace_cdvalid_o,
  input logic                  ace_cdready_i,
  input logic [AXI_DATA_W-1:0] ace_cddata_o,
  input logic                  ace_cdlast_o
);

  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;
  localparam int unsigned LAST_ID = 8;
  localparam int unsigned LEN_FIFO = 16;
  localparam int unsigned LEN_FIFO_W = 4;
  localparam logic [7:0] LINE_LEN = 8'(LINE_BEATS - 1);
  localparam logic [2:0] BEAT_SIZE = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;

  // ==========================================================================
  // HANDSHAKES
  // ==========================================================================
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic cd_fire;

  assign aw_fire = axi_awvalid_o && axi_awready_i;
  assign w_fire  = axi_wvalid_o && axi_wready_i;
  assign b_fire  = axi_bvalid_i && axi_bready_o;
  assign ar_fire = axi_arvalid_o && axi_arready_i;
  assign r_fire  = axi_rvalid_i && axi_rready_o;
  assign cd_fire = ace_cdvalid_o && ace_cdready_i;

  // Payloads held while a valid waits
  logic [AXI_ID_W+AXI_ADDR_W+8+3+2+1+4+3+3+2+2-1:0] aw_payload;
  logic [AXI_DATA_W+AXI_STRB_W:0]                   w_payload;
  logic [AXI_ID_W+2-1:0]                            b_payload;
  logic [AXI_ID_W+AXI_ADDR_W+8+3+2+1+4+3+4+2+2-1:0] ar_payload;
  logic [AXI_ID_W+AXI_DATA_W+4:0]                   r_payload;
  logic [AXI_ADDR_W+4+3-1:0]                        ac_payload;
  logic [AXI_DATA_W:0]                              cd_payload;

  assign aw_payload = {axi_awid_o, axi_awaddr_o, axi_awlen_o, axi_awsize_o, axi_awburst_o,
                       axi_awlock_o, axi_awcache_o, axi_awprot_o, axi_awsnoop_o,
                       axi_awdomain_o, axi_awbar_o};
  assign w_payload  = {axi_wdata_o, axi_wstrb_o, axi_wlast_o};
  assign b_payload  = {axi_bid_i, axi_bresp_i};
  assign ar_payload = {axi_arid_o, axi_araddr_o, axi_arlen_o, axi_arsize_o, axi_arburst_o,
                       axi_arlock_o, axi_arcache_o, axi_arprot_o, axi_arsnoop_o,
                       axi_ardomain_o, axi_arbar_o};
  assign r_payload  = {axi_rid_i, axi_rdata_i, axi_rresp_i, axi_rlast_i};
  assign ac_payload = {ace_acaddr_i, ace_acsnoop_i, ace_acprot_i};
  assign cd_payload = {ace_cddata_o, ace_cdlast_o};

  // ==========================================================================
  // READ BOOKKEEPING
  // ==========================================================================
  // A dataless read (CleanUnique, MakeUnique, the cache maintenance reads,
  // DVM and barriers) is answered by one R transfer whatever its ARLEN
  logic read_dataless;

  always_comb begin
    case (axi_arsnoop_o)
      4'b1000, 4'b1001, 4'b1011, 4'b1100, 4'b1101, 4'b1110, 4'b1111: read_dataless = 1'b1;
      default: read_dataless = axi_arbar_o[0];
    endcase
  end

  logic [NUM_IDS-1:0] read_open_q;
  logic [7:0]         read_len_q [NUM_IDS];
  logic [7:0]         read_beat_q [NUM_IDS];
  logic [NUM_IDS-1:0] write_open_q;
  logic [3:0]         rack_owed_q;
  logic [3:0]         wack_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_open_q  <= '0;
      write_open_q <= '0;
      for (int id = 0; id < NUM_IDS; id++) begin
        read_len_q[id]  <= '0;
        read_beat_q[id] <= '0;
      end
    end else begin
      if (ar_fire) begin
        read_open_q[axi_arid_o] <= 1'b1;
        read_len_q[axi_arid_o]  <= read_dataless ? 8'd0 : axi_arlen_o;
        read_beat_q[axi_arid_o] <= '0;
      end
      if (r_fire) begin
        read_beat_q[axi_rid_i] <= read_beat_q[axi_rid_i] + 8'd1;
        if (axi_rlast_i) begin
          read_open_q[axi_rid_i] <= 1'b0;
        end
      end
      if (aw_fire) begin
        write_open_q[axi_awid_o] <= 1'b1;
      end
      if (b_fire) begin
        write_open_q[axi_bid_i] <= 1'b0;
      end
    end
  end

  // ACE acknowledgements owed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rack_owed_q <= '0;
      wack_owed_q <= '0;
    end else begin
      rack_owed_q <= rack_owed_q + 4'(r_fire && axi_rlast_i) - 4'(axi_rack_o);
      wack_owed_q <= wack_owed_q + 4'(b_fire) - 4'(axi_wack_o);
    end
  end

  // ==========================================================================
  // WRITE BURST LENGTHS
  // ==========================================================================
  // W may run ahead of AW, so both lengths wait in FIFOs and are compared
  // in order once both exist.
  logic [7:0]            aw_len_q [LEN_FIFO];
  logic [7:0]            w_len_q [LEN_FIFO];
  logic [LEN_FIFO_W:0]   aw_head_q;
  logic [LEN_FIFO_W:0]   aw_tail_q;
  logic [LEN_FIFO_W:0]   w_head_q;
  logic [LEN_FIFO_W:0]   w_tail_q;
  logic [7:0]            w_beat_q;
  logic                  len_pop;

  assign len_pop = (aw_head_q != aw_tail_q) && (w_head_q != w_tail_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_head_q <= '0;
      aw_tail_q <= '0;
      w_head_q  <= '0;
      w_tail_q  <= '0;
      w_beat_q  <= '0;
      for (int i = 0; i < LEN_FIFO; i++) begin
        aw_len_q[i] <= '0;
        w_len_q[i]  <= '0;
      end
    end else begin
      if (aw_fire) begin
        aw_len_q[aw_tail_q[LEN_FIFO_W-1:0]] <= axi_awlen_o;
        aw_tail_q <= aw_tail_q + 1'b1;
      end
      if (w_fire) begin
        w_beat_q <= axi_wlast_o ? '0 : w_beat_q + 8'd1;
        if (axi_wlast_o) begin
          w_len_q[w_tail_q[LEN_FIFO_W-1:0]] <= w_beat_q;
          w_tail_q <= w_tail_q + 1'b1;
        end
      end
      if (len_pop) begin
        aw_head_q <= aw_head_q + 1'b1;
        w_head_q  <= w_head_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  // Valid held until ready, payload stable
  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_awvalid_o && !axi_awready_i |=> axi_awvalid_o && $stable(
      aw_payload
  ));
  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_wvalid_o && !axi_wready_i |=> axi_wvalid_o && $stable(
      w_payload
  ));
  a_b_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_bvalid_i && !axi_bready_o |=> axi_bvalid_i && $stable(
      b_payload
  ));
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_arvalid_o && !axi_arready_i |=> axi_arvalid_o && $stable(
      ar_payload
  ));
  a_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rvalid_i && !axi_rready_o |=> axi_rvalid_i && $stable(
      r_payload
  ));
  a_ac_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ace_acvalid_i && !ace_acready_o |=> ace_acvalid_i && $stable(
      ac_payload
  ));
  a_cr_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ace_crvalid_o && !ace_crready_i |=> ace_crvalid_o && $stable(
      ace_crresp_o
  ));
  a_cd_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ace_cdvalid_o && !ace_cdready_i |=> ace_cdvalid_o && $stable(
      cd_payload
  ));

  // Known handshake signals out of reset
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        axi_awvalid_o,
        axi_wvalid_o,
        axi_bready_o,
        axi_arvalid_o,
        axi_rready_o,
        axi_rack_o,
        axi_wack_o,
        ace_acready_o,
        ace_crvalid_o,
        ace_cdvalid_o
      }
  ));

  // Nothing offered or accepted by the core while it is in reset
  // The reset is sampled on the clock here on purpose, to see the port during reset.
  a_quiet_in_reset :
  assert property (@(posedge clk_i)
    !rst_ni |-> !(axi_awvalid_o || axi_wvalid_o || axi_arvalid_o || ace_crvalid_o
                  || ace_cdvalid_o || ace_acready_o || axi_rack_o || axi_wack_o));

  // IDs and burst shapes
  a_ar_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_arvalid_o |-> axi_arid_o <= AXI_ID_W'(LAST_ID));
  a_aw_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_awvalid_o |-> axi_awid_o <= AXI_ID_W'(LAST_ID));
  a_ar_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_arvalid_o |-> (axi_arid_o == AXI_ID_IO) ? (axi_arlen_o == '0)
                      : (axi_arlen_o == LINE_LEN && axi_arsize_o == BEAT_SIZE
                         && axi_arburst_o == BURST_INCR));
  a_aw_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_awvalid_o |-> (axi_awid_o == AXI_ID_IO) ? (axi_awlen_o == '0)
                      : (axi_awlen_o == LINE_LEN && axi_awsize_o == BEAT_SIZE
                         && axi_awburst_o == BURST_INCR));
  a_ar_unique_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_fire |-> !read_open_q[axi_arid_o]);
  a_aw_unique_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_fire |-> !write_open_q[axi_awid_o]);

  // Responses match a request, RLAST and WLAST on the right beat
  a_r_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rvalid_i |-> read_open_q[axi_rid_i]);
  a_r_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_fire |-> axi_rlast_i == (read_beat_q[axi_rid_i] == read_len_q[axi_rid_i]));
  a_b_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_bvalid_i |-> write_open_q[axi_bid_i]);
  a_w_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    len_pop |-> aw_len_q[aw_head_q[LEN_FIFO_W-1:0]] == w_len_q[w_head_q[LEN_FIFO_W-1:0]]);
  a_w_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire |-> w_beat_q <= LINE_LEN);

  // RACK and WACK only for completed transactions
  a_rack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rack_o |-> rack_owed_q != '0);
  a_wack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_wack_o |-> wack_owed_q != '0);

  // Snoop data in whole lines
  logic [1:0] cd_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cd_beat_q <= '0;
    end else if (cd_fire) begin
      cd_beat_q <= ace_cdlast_o ? '0 : cd_beat_q + 2'd1;
    end
  end

  a_cd_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cd_fire |-> ace_cdlast_o == (cd_beat_q == 2'(LINE_BEATS - 1)));

  // Payload bits read only through the stability checks above
  logic unused;
  assign unused = ^{axi_bresp_i, axi_rresp_i, axi_arlock_o, axi_awlock_o};

endmodule

bind enc_core enc_core_chk u_chk (.*);

// Assertions on the data cache, bound into enc_dcu.

// The checker reads only some fields of the structs it is given, and its
// disable condition samples the asynchronous reset.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module enc_dcu_chk
  import enc_pkg::*;
  import enc_dcu_pkg::*;
(
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  logic                               walk_active_q,
  input  mesi_e [DC_SETS-1:0][DC_WAYS-1:0]   state_q,
  input  drain_t                             lsu_dcu_drain_i,
  input  logic                               dcu_lsu_drain_ready_o,
  input  own_req_t                           lsu_dcu_own_i,
  input  logic                               dcu_lsu_own_ready_o,
  input  line_event_t                        dcu_lsu_event_o,
  input  logic [NUM_LS_PIPES-1:0]            tag_we,
  input  logic [NUM_LS_PIPES-1:0][DC_SET_W-1:0] tag_addr,
  input  logic [NUM_MSHR-1:0]                mshr_valid,
  input  line_addr_t [NUM_MSHR-1:0]          mshr_line,
  input  logic [NUM_EVB-1:0]                 evb_valid,
  input  line_addr_t [NUM_EVB-1:0]           evb_line,
  input  logic                               axi_awvalid_o,
  input  logic                               axi_awready_i,
  input  logic [AXI_ID_W-1:0]                axi_awid_o,
  input  logic [AXI_ADDR_W-1:0]              axi_awaddr_o,
  input  logic                               axi_wvalid_o,
  input  logic                               axi_wready_i,
  input  logic [AXI_DATA_W-1:0]              axi_wdata_o,
  input  logic                               axi_wlast_o,
  input  logic                               axi_bvalid_i,
  input  logic                               axi_bready_o,
  input  logic                               axi_wack_o,
  input  logic                               axi_arvalid_o,
  input  logic                               axi_arready_i,
  input  logic [AXI_ID_W-1:0]                axi_arid_o,
  input  logic [AXI_ADDR_W-1:0]              axi_araddr_o,
  input  logic [3:0]                         axi_arsnoop_o,
  input  logic                               axi_rvalid_i,
  input  logic                               axi_rready_o,
  input  logic [AXI_ID_W-1:0]                axi_rid_i,
  input  logic [3:0]                         axi_rresp_i,
  input  logic                               axi_rlast_i,
  input  logic                               axi_rack_o,
  input  iline_resp_t                        dcu_ifu_iline_o,
  input  logic                               ace_acvalid_i,
  input  logic                               ace_acready_o,
  input  logic [3:0]                         ace_acsnoop_i,
  input  logic                               ace_crvalid_o,
  input  logic                               ace_crready_i,
  input  logic [4:0]                         ace_crresp_o,
  input  logic                               ace_cdvalid_o,
  input  logic                               ace_cdready_i,
  input  logic [AXI_DATA_W-1:0]              ace_cddata_o,
  input  logic                               ace_cdlast_o,
  input  logic                               lock_valid,
  input  logic                               atomic_bank_write,
  input  logic                               snoop_state_we,
  input  logic                               alloc_valid,
  input  logic                               alloc_free,
  input  logic [MSHR_ID_W-1:0]               alloc_id,
  input  logic                               fill_req,
  input  logic [MSHR_ID_W-1:0]               fill_id,
  input  logic                               lp0_take_fill,
  input  logic                               fill_done,
  input  logic                               fill_reissue,
  input  line_stage_t                        lp1_q,
  input  logic                               drain_fire,
  input  logic                               lp1_fill,
  input  logic                               lp1_hit,
  input  bus_err_t                           dcu_gct_bus_err_o
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // AXI HANDSHAKES
  // ==========================================================================
  ar_stable :
  assert property (axi_arvalid_o && !axi_arready_i |=> axi_arvalid_o && $stable(
      axi_arid_o
  ) && $stable(
      axi_araddr_o
  ) && $stable(
      axi_arsnoop_o
  ));

  aw_stable :
  assert property (axi_awvalid_o && !axi_awready_i |=> axi_awvalid_o && $stable(
      axi_awid_o
  ) && $stable(
      axi_awaddr_o
  ));

  w_stable :
  assert property (axi_wvalid_o && !axi_wready_i |=> axi_wvalid_o && $stable(
      axi_wdata_o
  ) && $stable(
      axi_wlast_o
  ));

  rack_after_last :
  assert property (axi_rvalid_i && axi_rready_o && axi_rlast_i |=> axi_rack_o);

  rack_only_after_last :
  assert property (axi_rack_o |-> $past(axi_rvalid_i && axi_rready_o && axi_rlast_i));

  // RREADY is low exactly while the line pipe sends an I-cache hit, whatever
  // the beat on R. While it is high the IFU port carries R beats only.
  r_held_for_sender :
  assert property (!axi_rready_o |-> dcu_ifu_iline_o.valid);

  r_open_without_sender :
  assert property (
    axi_rready_o && dcu_ifu_iline_o.valid |->
      axi_rvalid_i && ((axi_rid_i == AXI_ID_ICACHE0) || (axi_rid_i == AXI_ID_ICACHE1)));

  wack_after_b :
  assert property (axi_bvalid_i && axi_bready_o |=> axi_wack_o);

  wack_only_after_b :
  assert property (axi_wack_o |-> $past(axi_bvalid_i && axi_bready_o));

  read_id_range :
  assert property (axi_arvalid_o |-> axi_arid_o <= AXI_ID_IO);

  write_id_range :
  assert property (axi_awvalid_o |-> axi_awid_o <= AXI_ID_IO);

  // ==========================================================================
  // RESET WALK
  // ==========================================================================
  quiet_during_walk :
  assert property (walk_active_q |-> !axi_arvalid_o && !axi_awvalid_o && !dcu_lsu_drain_ready_o);

  no_snoop_during_walk :
  assert property (walk_active_q |-> !ace_acready_o);

  // ==========================================================================
  // SNOOP CHANNELS
  // ==========================================================================
  ac_known_snoop :
  assert property (
    ace_acvalid_i && ace_acready_o |->
      ace_acsnoop_i inside {SNOOP_READ_ONCE, SNOOP_READ_SHARED, SNOOP_READ_CLEAN,
                            SNOOP_READ_NSD, SNOOP_READ_UNIQUE, SNOOP_CLEAN_SHARED,
                            SNOOP_CLEAN_INVALID, SNOOP_MAKE_INVALID});

  cr_stable :
  assert property (ace_crvalid_o && !ace_crready_i |=> ace_crvalid_o && $stable(ace_crresp_o));

  cd_stable :
  assert property (ace_cdvalid_o && !ace_cdready_i |=> ace_cdvalid_o && $stable(
      ace_cddata_o
  ) && $stable(
      ace_cdlast_o
  ));

  one_snoop_in_flight :
  assert property (ace_acvalid_i && ace_acready_o |=> !ace_acready_o);

  cr_error_clear :
  assert property (ace_crvalid_o |-> !ace_crresp_o[CR_ERROR]);

  cr_pass_dirty_has_data :
  assert property (ace_crvalid_o && ace_crresp_o[CR_PASS_DIRTY] |-> ace_crresp_o[CR_DATA_TRANSFER]);

  // A snoop never changes a line in the cycle a drain or an AMO writes it
  snoop_alone_in_lp1 :
  assert property (snoop_state_we |-> !drain_fire && !atomic_bank_write);

  bus_err_has_address :
  assert property (dcu_gct_bus_err_o.valid |-> dcu_gct_bus_err_o.paddr[LINE_OFF_W-1:0] == '0);

  // ==========================================================================
  // LINE STATES
  // ==========================================================================
  // A ReadNotSharedDirty fill never carries IsShared with PassDirty
  no_shared_dirty_fill :
  assert property (
    axi_rvalid_i && axi_rready_o && axi_rlast_i && axi_rid_i < AXI_ID_W'(NUM_MSHR) |->
      !(axi_rresp_i[RRESP_IS_SHARED] && axi_rresp_i[RRESP_PASS_DIRTY]));

  drain_into_owned :
  assert property (
    dcu_lsu_drain_ready_o |->
      state_q[lsu_dcu_drain_i.paddr[LINE_OFF_W +: DC_SET_W]][lsu_dcu_drain_i.way]
        inside {MESI_E, MESI_M});

  drain_needs_request :
  assert property (dcu_lsu_drain_ready_o |-> lsu_dcu_drain_i.valid);

  own_ready_needs_request :
  assert property (dcu_lsu_own_ready_o |-> lsu_dcu_own_i.valid);

  error_names_mshr :
  assert property (dcu_lsu_event_o.valid && dcu_lsu_event_o.err |-> dcu_lsu_event_o.mshr_valid);

  // A line is never installed twice, so no fill finds its line present
  fill_into_absent_line :
  assert property (lp1_fill |-> !lp1_hit);

  tag_copies_together :
  assert property (tag_we[0] == tag_we[1] && (!tag_we[0] || tag_addr[0] == tag_addr[1]));

  // ==========================================================================
  // MSHRS AND EVICTION BUFFER
  // ==========================================================================
  for (genvar i = 0; i < NUM_MSHR; i++) begin : g_mshr
    for (genvar j = i + 1; j < NUM_MSHR; j++) begin : g_pair
      mshr_lines_differ :
      assert property (mshr_valid[i] && mshr_valid[j] |-> mshr_line[i] != mshr_line[j]);
    end
  end

  // Each miss sends one read and offers one fill, after its last beat. A
  // reissued CleanUnique starts a new miss in the same MSHR.
  logic [NUM_MSHR-1:0] miss_sent_q;
  logic [NUM_MSHR-1:0] miss_arrived_q;
  logic [NUM_MSHR-1:0] miss_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_sent_q    <= '0;
      miss_arrived_q <= '0;
      miss_taken_q   <= '0;
    end else begin
      for (int i = 0; i < NUM_MSHR; i++) begin
        if (axi_arvalid_o && axi_arready_i && axi_arid_o == AXI_ID_W'(i)) begin
          miss_sent_q[i] <= 1'b1;
        end
        if (axi_rvalid_i && axi_rready_o && axi_rlast_i && axi_rid_i == AXI_ID_W'(i)) begin
          miss_arrived_q[i] <= 1'b1;
        end
        if (lp0_take_fill && fill_id == MSHR_ID_W'(i)) begin
          miss_taken_q[i] <= 1'b1;
        end
        if ((fill_done || fill_reissue) && lp1_q.mshr == MSHR_ID_W'(i)) begin
          miss_sent_q[i]    <= 1'b0;
          miss_arrived_q[i] <= 1'b0;
          miss_taken_q[i]   <= 1'b0;
        end
        if (alloc_valid && alloc_free && alloc_id == MSHR_ID_W'(i)) begin
          miss_sent_q[i]    <= 1'b0;
          miss_arrived_q[i] <= 1'b0;
          miss_taken_q[i]   <= 1'b0;
        end
      end
    end
  end

  for (genvar i = 0; i < NUM_MSHR; i++) begin : g_miss
    mshr_one_read :
    assert property (
      axi_arvalid_o && axi_arready_i && axi_arid_o == AXI_ID_W'(i) |-> !miss_sent_q[i]);
    mshr_one_fill :
    assert property (
      fill_req && fill_id == MSHR_ID_W'(i) |-> miss_arrived_q[i] && !miss_taken_q[i]);
  end

  for (genvar i = 0; i < NUM_EVB; i++) begin : g_evb
    for (genvar j = i + 1; j < NUM_EVB; j++) begin : g_pair
      evb_lines_differ :
      assert property (evb_valid[i] && evb_valid[j] |-> evb_line[i] != evb_line[j]);
    end
  end

endmodule

bind enc_dcu enc_dcu_chk u_chk (
  .*,
  .evb_valid(u_bus.evb_valid),
  .evb_line (u_bus.evb_line)
);

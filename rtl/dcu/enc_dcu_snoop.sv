// Snoop unit of the data cache: AC, CR and CD channels and the snoop holds.
module enc_dcu_snoop
  import enc_pkg::*;
  import enc_dcu_pkg::*;
(
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic                                walk_done_i,

  // AC, CR and CD
  input  logic                                ace_acvalid_i,
  output logic                                ace_acready_o,
  /* verilator lint_off UNUSEDSIGNAL */  // snoops are line-aligned
  input  logic [AXI_ADDR_W-1:0]               ace_acaddr_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [3:0]                          ace_acsnoop_i,
  output logic                                ace_crvalid_o,
  input  logic                                ace_crready_i,
  output logic [CR_RESP_W-1:0]                ace_crresp_o,
  output logic                                ace_cdvalid_o,
  input  logic                                ace_cdready_i,
  output logic [AXI_DATA_W-1:0]               ace_cddata_o,
  output logic                                ace_cdlast_o,

  // Holds
  input  logic [NUM_MSHR-1:0]                 mshr_valid_i,
  input  logic [NUM_MSHR-1:0]                 mshr_arrived_i,
  input  line_addr_t [NUM_MSHR-1:0]           mshr_line_i,
  input  logic                                reserved_i,
  input  line_addr_t                          reserved_line_i,
  input  logic                                lock_i,
  input  line_addr_t                          lock_line_i,

  // LP0 request
  input  logic                                lp_idle_i,
  output logic                                take_o,
  output line_addr_t                          line_o,

  // LP1 lookup
  input  logic                                lp1_snoop_i,
  input  logic                                hit_i,
  input  mesi_e                               hit_state_i,
  input  logic [NUM_EVB-1:0]                  evb_valid_i,
  input  logic [NUM_EVB-1:0]                  evb_live_i,
  input  line_addr_t [NUM_EVB-1:0]            evb_line_i,
  output logic                                state_we_o,
  output mesi_e                               state_o,
  output logic                                bank_read_o,
  output logic                                evb_kill_o,
  output logic [EVB_IDX_W-1:0]                evb_idx_o,
  output logic [EVB_IDX_W-1:0]                evb_read_idx_o,

  // Line data, one cycle after LP1
  input  logic [DC_BANKS-1:0][XLEN-1:0]       bank_rdata_i,
  input  logic [LINE_BITS-1:0]                evb_rdata_i
);

  // ==========================================================================
  // SNOOP REGISTER
  // ==========================================================================
  logic                    busy_q;
  logic                    issued_q;
  logic                    answered_q;
  line_addr_t              line_q;
  snoop_e                  kind_q;
  logic [SNOOP_HOLD_W-1:0] hold_count_q;
  logic                    hold_expired_q;
  logic                    ac_fire;
  logic                    done;

  logic                    cr_valid_q;
  logic [CR_RESP_W-1:0]    cr_resp_q;
  logic                    capture_q;
  logic                    capture_evb_q;
  logic [EVB_IDX_W-1:0]    evb_read_idx_q;
  logic                    cd_pending_q;
  logic                    cd_fire;
  logic [BEAT_W-1:0]       cd_beat_q;
  logic [LINE_BITS-1:0]    cd_line_q;

  assign ace_acready_o = walk_done_i && (!busy_q || done);
  assign ac_fire       = ace_acvalid_i && ace_acready_o;
  assign done          = answered_q && !cr_valid_q && !capture_q && !cd_pending_q;
  assign line_o        = line_q;

  // ==========================================================================
  // HOLDS
  // ==========================================================================
  // A fill whose data has arrived has sent its RACK but is not in the cache
  // yet, so the snoop waits for it rather than answering from stale state.
  logic fill_hold;
  logic reserve_hold;
  logic lock_hold;

  always_comb begin
    fill_hold = 1'b0;
    for (int i = 0; i < NUM_MSHR; i++) begin
      fill_hold |= mshr_valid_i[i] && mshr_arrived_i[i] && (mshr_line_i[i] == line_q);
    end
  end

  assign reserve_hold = reserved_i && (reserved_line_i == line_q) && !hold_expired_q;
  assign lock_hold    = lock_i && (lock_line_i == line_q);
  assign take_o       = busy_q && !issued_q && lp_idle_i
                        && !fill_hold && !reserve_hold && !lock_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q         <= 1'b0;
      issued_q       <= 1'b0;
      answered_q     <= 1'b0;
      line_q         <= '0;
      kind_q         <= SNOOP_READ_ONCE;
      hold_count_q   <= '0;
      hold_expired_q <= 1'b0;
    end else begin
      if (ac_fire) begin
        busy_q         <= 1'b1;
        issued_q       <= 1'b0;
        answered_q     <= 1'b0;
        line_q         <= ace_acaddr_i[PADDR_W-1:LINE_OFF_W];
        kind_q         <= snoop_e'(ace_acsnoop_i);
        hold_count_q   <= '0;
        hold_expired_q <= 1'b0;
      end else if (done) begin
        busy_q <= 1'b0;
      end

      if (take_o) begin
        issued_q <= 1'b1;
      end
      if (lp1_snoop_i) begin
        answered_q <= 1'b1;
      end

      if (busy_q && !issued_q && reserve_hold) begin
        hold_count_q <= hold_count_q + 1'b1;
        if (hold_count_q == SNOOP_HOLD_W'(SNOOP_HOLD_CYCLES - 1)) begin
          hold_expired_q <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // LP1 ANSWER
  // ==========================================================================
  logic                   evb_hit;
  logic [EVB_IDX_W-1:0]   evb_idx;
  logic [CR_RESP_W-1:0]   resp;
  logic                   keeps;
  logic                   send_data;

  always_comb begin
    evb_hit = 1'b0;
    evb_idx = '0;
    for (int e = 0; e < NUM_EVB; e++) begin
      if (evb_valid_i[e] && evb_live_i[e] && (evb_line_i[e] == line_q)) begin
        evb_hit = 1'b1;
        evb_idx = EVB_IDX_W'(e);
      end
    end
  end

  always_comb begin
    resp      = '0;
    keeps     = 1'b0;
    send_data = 1'b0;
    state_o   = hit_state_i;

    if (hit_i) begin
      resp[CR_WAS_UNIQUE] = (hit_state_i != MESI_S);
      unique case (kind_q)
        SNOOP_READ_ONCE: begin
          keeps     = 1'b1;
          send_data = (hit_state_i != MESI_S);
        end
        SNOOP_READ_SHARED, SNOOP_READ_CLEAN, SNOOP_READ_NSD: begin
          keeps     = 1'b1;
          send_data = (hit_state_i != MESI_S);
          resp[CR_PASS_DIRTY] = (hit_state_i == MESI_M);
          state_o   = MESI_S;
        end
        SNOOP_CLEAN_SHARED: begin
          keeps     = 1'b1;
          send_data = (hit_state_i == MESI_M);
          resp[CR_PASS_DIRTY] = (hit_state_i == MESI_M);
          if (hit_state_i == MESI_M) begin
            state_o = MESI_E;
          end
        end
        SNOOP_READ_UNIQUE, SNOOP_CLEAN_INVALID: begin
          send_data = (hit_state_i != MESI_S);
          resp[CR_PASS_DIRTY] = (hit_state_i == MESI_M);
          state_o   = MESI_I;
        end
        SNOOP_MAKE_INVALID: begin
          state_o = MESI_I;
        end
        default: begin
          resp = '0;
        end
      endcase
    end else if (evb_hit) begin
      resp[CR_WAS_UNIQUE] = 1'b1;
      keeps     = (kind_q == SNOOP_READ_ONCE);
      send_data = (kind_q != SNOOP_MAKE_INVALID);
      resp[CR_PASS_DIRTY] = send_data && !keeps;
    end

    resp[CR_ERROR]         = 1'b0;
    resp[CR_IS_SHARED]     = keeps;
    resp[CR_DATA_TRANSFER] = send_data;
  end

  assign state_we_o  = lp1_snoop_i && hit_i && (state_o != hit_state_i);
  assign bank_read_o = lp1_snoop_i && hit_i && send_data;
  assign evb_kill_o  = lp1_snoop_i && !hit_i && evb_hit && !keeps;
  assign evb_idx_o   = evb_idx;
  assign evb_read_idx_o = evb_read_idx_q;

  // ==========================================================================
  // CR CHANNEL
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cr_valid_q <= 1'b0;
      cr_resp_q  <= '0;
    end else if (lp1_snoop_i) begin
      cr_valid_q <= 1'b1;
      cr_resp_q  <= resp;
    end else if (ace_crready_i) begin
      cr_valid_q <= 1'b0;
    end
  end

  assign ace_crvalid_o = cr_valid_q;
  assign ace_crresp_o  = cr_resp_q;

  // ==========================================================================
  // CD CHANNEL
  // ==========================================================================
  // The banks and the eviction buffer are read on the LP1 edge, and the line
  // is captured one cycle later. Beats wait for the CR handshake, so an L2
  // that takes CD only after CR never sees a beat it is not ready to count.
  assign cd_fire = ace_cdvalid_o && ace_cdready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q      <= 1'b0;
      capture_evb_q  <= 1'b0;
      evb_read_idx_q <= '0;
      cd_pending_q   <= 1'b0;
      cd_beat_q      <= '0;
    end else begin
      capture_q      <= lp1_snoop_i && send_data;
      capture_evb_q  <= lp1_snoop_i && send_data && !hit_i;
      if (lp1_snoop_i) begin
        evb_read_idx_q <= evb_idx;
      end
      if (capture_q) begin
        cd_pending_q <= 1'b1;
        cd_beat_q    <= '0;
      end else if (cd_fire) begin
        cd_beat_q <= cd_beat_q + 1'b1;
        if (cd_beat_q == BEAT_W'(LINE_BEATS - 1)) begin
          cd_pending_q <= 1'b0;
        end
      end
    end
  end

  // Line data is not reset
  always_ff @(posedge clk_i) begin
    if (capture_q) begin
      for (int b = 0; b < DC_BANKS; b++) begin
        cd_line_q[b*XLEN+:XLEN] <= capture_evb_q ? evb_rdata_i[b*XLEN+:XLEN] : bank_rdata_i[b];
      end
    end
  end

  assign ace_cdvalid_o = cd_pending_q && !cr_valid_q;
  assign ace_cddata_o  = cd_line_q[cd_beat_q*AXI_DATA_W +: AXI_DATA_W];
  assign ace_cdlast_o  = (cd_beat_q == BEAT_W'(LINE_BEATS - 1));

endmodule

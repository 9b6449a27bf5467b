// Line states, pseudo-LRU replacement and the set predictor of the data cache.
module enc_dcu_state
  import enc_pkg::*;
  import enc_dcu_pkg::*;
(
  input  logic                                      clk_i,
  input  logic                                      rst_ni,

  // Set prediction in A0 and its training in A2
  // verilator lint_off UNUSEDSIGNAL
  // Only the way, its valid and the hash of a request are read, and only the
  // mispredict flag of a response
  input  dc_req_a0_t    [NUM_LS_PIPES-1:0]          req_i,
  input  dc_resp_a2_t   [NUM_LS_PIPES-1:0]          resp_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic          [NUM_LS_PIPES-1:0][DC_WAY_W-1:0] pred_way_o,
  input  logic          [NUM_LS_PIPES-1:0]          hit_i,
  input  logic          [NUM_LS_PIPES-1:0][DC_WAY_W-1:0] way_i,
  input  logic          [NUM_LS_PIPES-1:0][DC_SET_W-1:0] set_i,
  input  logic          [NUM_LS_PIPES-1:0][SETPRED_HASH_W-1:0] hash_i,

  // State writes
  input  logic                                      drain_mark_i,
  input  logic          [DC_SET_W-1:0]              drain_set_i,
  input  logic          [DC_WAY_W-1:0]              drain_way_i,
  input  logic                                      lp1_fill_i,
  input  logic          [DC_SET_W-1:0]              lp1_set_i,
  input  logic          [DC_WAY_W-1:0]              lp1_way_i,
  input  mesi_e                                     lp1_fill_state_i,
  input  logic                                      lp1_upgrade_i,
  input  logic          [DC_WAY_W-1:0]              lp1_hit_way_i,
  input  logic                                      atomic_write_i,
  input  logic                                      snoop_state_we_i,
  input  mesi_e                                     snoop_state_i,

  output mesi_e         [DC_SETS-1:0][DC_WAYS-1:0]  state_o,
  output logic          [DC_SETS-1:0][PLRU_W-1:0]   plru_o
);

  localparam int unsigned PIPES = NUM_LS_PIPES;

  mesi_e [DC_SETS-1:0][DC_WAYS-1:0]    state_q;
  logic  [DC_SETS-1:0][PLRU_W-1:0]     plru_q;
  logic  [SETPRED_N-1:0][DC_WAY_W-1:0] setpred_q;

  assign state_o = state_q;
  assign plru_o  = plru_q;

  function automatic logic [PLRU_W-1:0] plru_touch(logic [PLRU_W-1:0] tree,
                                                   logic [DC_WAY_W-1:0] way);
    logic [PLRU_W-1:0] next;
    next = tree;
    next[0] = ~way[2];
    next[1 + way[2]] = ~way[1];
    next[3 + {way[2], way[1]}] = ~way[0];
    return next;
  endfunction

  // ==========================================================================
  // SET PREDICTION
  // ==========================================================================
  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      pred_way_o[p] = req_i[p].way_valid ? req_i[p].way : setpred_q[req_i[p].hash];
    end
  end

  // ==========================================================================
  // STATE, REPLACEMENT AND PREDICTOR UPDATES
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int set = 0; set < DC_SETS; set++) begin
        for (int w = 0; w < DC_WAYS; w++) begin
          state_q[set][w] <= MESI_I;
        end
      end
      plru_q    <= '0;
      setpred_q <= '0;
    end else begin
      for (int p = 0; p < PIPES; p++) begin
        if (hit_i[p]) begin
          plru_q[set_i[p]] <= plru_touch(plru_q[set_i[p]], way_i[p]);
        end
        if (resp_i[p].set_mispredict) begin
          setpred_q[hash_i[p]] <= way_i[p];
        end
      end

      // A drain that may write marks its line M whether or not it gets its
      // bank, which keeps the load pipes' bank grants off the state flops.
      // A line marked early costs at most one extra write-back. The line
      // pipe writes below come later and win.
      if (drain_mark_i) begin
        state_q[drain_set_i][drain_way_i] <= MESI_M;
      end
      if (lp1_fill_i) begin
        state_q[lp1_set_i][lp1_way_i] <= lp1_fill_state_i;
        plru_q[lp1_set_i] <= plru_touch(plru_q[lp1_set_i], lp1_way_i);
      end
      if (lp1_upgrade_i) begin
        state_q[lp1_set_i][lp1_hit_way_i] <= MESI_E;
      end
      if (atomic_write_i) begin
        state_q[lp1_set_i][lp1_hit_way_i] <= MESI_M;
      end
      if (snoop_state_we_i) begin
        state_q[lp1_set_i][lp1_hit_way_i] <= snoop_state_i;
      end
    end
  end

endmodule

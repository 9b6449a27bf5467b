// Behavioural D-cache for the LSU testbench: tags, set predictor, MSHRs, events and memory.
module lsu_dcache_model
  import enc_pkg::*;
  import lsu_model_pkg::*;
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

  // ==========================================================================
  // KNOBS (percent per cycle or per access)
  // ==========================================================================
  int unsigned bank_rate    = 5;
  int unsigned refuse_rate  = 10;
  int unsigned snoop_rate   = 1;
  int unsigned shared_rate  = 20;     // load fills that arrive in S
  int unsigned drain_rate   = 70;
  int unsigned own_rate     = 70;
  int unsigned err_rate     = 0;
  // Index the predictor by set and hash, so two loads of one hash in
  // different sets do not retrain it against each other without end
  bit          pred_by_set  = 1'b0;
  // Percent of refills whose victim gets no invalidation event of its own
  int unsigned silent_victim_rate = 50;
  int unsigned fill_latency = 12;
  // Lines whose fills end with a bus error after err_latency cycles:
  // err_line fails every fill, and the err_a3_count lines from err_a3_line
  // fail only the fills of A3 requests
  bit          err_lines    = 1'b0;
  logic [PADDR_W-1:LINE_OFF_W] err_line;
  logic [PADDR_W-1:LINE_OFF_W] err_a3_line;
  int unsigned err_a3_count = 64;
  int unsigned err_latency  = 60;
  int unsigned err_fills    = 0;
  int unsigned errors       = 0;
  int unsigned stale_drains = 0;
  int unsigned fills        = 0;
  int unsigned snoops       = 0;

  // ==========================================================================
  // STATE
  // ==========================================================================
  typedef logic [PADDR_W-1:LINE_OFF_W] line_t;

  logic [DC_TAG_W-1:0]  tag_q   [DC_SETS][DC_WAYS];
  mesi_e                state_q [DC_SETS][DC_WAYS];
  // Tags as they will be once every queued event is broadcast
  logic [DC_TAG_W-1:0]  future_tag_q   [DC_SETS][DC_WAYS];
  mesi_e                future_state_q [DC_SETS][DC_WAYS];
  logic [DC_WAY_W-1:0]  pred_q  [1 << (SETPRED_HASH_W + DC_SET_W)];

  function automatic int pred_index(logic [SETPRED_HASH_W-1:0] hash, logic [DC_SET_W-1:0] set);
    return pred_by_set ? int'({set, hash}) : int'(hash);
  endfunction
  byte unsigned         mem     [longint unsigned];

  typedef struct {
    bit                   valid;
    line_t                line;
    bit                   own;
    int                   timer;
  } mshr_t;

  mshr_t       mshr_q [NUM_MSHR];
  line_event_t event_fifo[$];
  line_t       own_fifo[$];
  int          own_timer[$];

  function automatic byte unsigned read_byte(longint unsigned addr);
    if (mem.exists(addr)) begin
      return mem[addr];
    end
    return lsu_model::backing(addr);
  endfunction

  function automatic xlen_t read_dw(longint unsigned addr);
    xlen_t value;
    for (int b = 0; b < 8; b++) begin
      value[b*8 +: 8] = read_byte({addr[63:3], 3'b000} + b);
    end
    return value;
  endfunction

  function automatic int find_future_way(logic [DC_SET_W-1:0] set, logic [DC_TAG_W-1:0] tag);
    for (int w = 0; w < DC_WAYS; w++) begin
      if ((future_state_q[set][w] != MESI_I) && (future_tag_q[set][w] == tag)) begin
        return w;
      end
    end
    return -1;
  endfunction

  function automatic int err_kind(line_t line);
    if (err_lines && (line == err_line)) begin
      return 0;
    end
    if (err_lines && (line >= err_a3_line) && (line - err_a3_line < line_t'(err_a3_count))) begin
      return 1;
    end
    return -1;
  endfunction

  // ==========================================================================
  // DIRECTED HOOKS
  // ==========================================================================
  task automatic install(line_t line, int way, mesi_e state);
    tag_q[line[11:LINE_OFF_W]][way]          = line[PADDR_W-1:12];
    state_q[line[11:LINE_OFF_W]][way]        = state;
    future_tag_q[line[11:LINE_OFF_W]][way]   = line[PADDR_W-1:12];
    future_state_q[line[11:LINE_OFF_W]][way] = state;
  endtask


  task automatic push_event(line_event_e kind, line_t line, int way, mesi_e state);
    line_event_t ev;
    ev       = '0;
    ev.valid = 1'b1;
    ev.kind  = kind;
    ev.set   = line[11:LINE_OFF_W];
    ev.way   = DC_WAY_W'(way);
    ev.line  = line;
    ev.state = state;
    event_fifo.push_back(ev);
    apply_future(ev);
  endtask

  function automatic void apply_future(line_event_t ev);
    if (!ev.err) begin
      if (ev.kind == LINE_INVAL) begin
        future_state_q[ev.set][ev.way] = MESI_I;
      end else begin
        future_tag_q[ev.set][ev.way]   = ev.line[PADDR_W-1:12];
        future_state_q[ev.set][ev.way] = ev.state;
      end
    end
  endfunction

  // ==========================================================================
  // A1 ARRAY READ
  // ==========================================================================
  dc_req_a0_t [NUM_LS_PIPES-1:0]     a1_q;
  dc_req_a0_t [NUM_LS_PIPES-1:0]     a2_q;
  logic [NUM_LS_PIPES-1:0]           a2_bank_q;
  logic [NUM_LS_PIPES-1:0][DC_WAY_W-1:0] a2_pred_q;
  xlen_t [NUM_LS_PIPES-1:0]          a2_data_q;
  // Tags are read in A1 with the data and compared in A2
  logic [DC_TAG_W-1:0]  a2_tag_q   [NUM_LS_PIPES][DC_WAYS];
  mesi_e                a2_state_q [NUM_LS_PIPES][DC_WAYS];

  // Read in the sequential block below, ahead of the tag updates, so the
  // A1 snapshot never races an event applied at the same edge.

  // ==========================================================================
  // A2 RESPONSE
  // ==========================================================================
  always_comb begin
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      int way;
      way = -1;
      for (int w = DC_WAYS - 1; w >= 0; w--) begin
        if ((a2_state_q[p][w] != MESI_I) && (a2_tag_q[p][w] == lsu_dcu_tag_i[p].tag)) begin
          way = w;
        end
      end
      dcu_lsu_resp_o[p]                = '0;
      dcu_lsu_resp_o[p].hit            = (way >= 0);
      dcu_lsu_resp_o[p].way            = (way >= 0) ? DC_WAY_W'(way) : '0;
      dcu_lsu_resp_o[p].state          = (way >= 0) ? a2_state_q[p][way] : MESI_I;
      dcu_lsu_resp_o[p].set_mispredict = !a2_q[p].sta && (way >= 0)
                                         && (DC_WAY_W'(way) != a2_pred_q[p]);
      dcu_lsu_resp_o[p].bank_conflict  = a2_bank_q[p];
      dcu_lsu_resp_o[p].data           = a2_data_q[p];
    end
  end

  // ==========================================================================
  // A3 MISS REQUESTS
  // ==========================================================================
  logic [NUM_LS_PIPES-1:0] refuse_q;

  always_comb begin
    logic [NUM_MSHR-1:0] taken;
    for (int m = 0; m < NUM_MSHR; m++) begin
      taken[m] = mshr_q[m].valid;
    end
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      dcu_lsu_miss_o[p] = '0;
      if (lsu_dcu_miss_i[p].valid && !refuse_q[p]) begin
        for (int m = NUM_MSHR - 1; m >= 0; m--) begin
          if (mshr_q[m].valid && (mshr_q[m].line == lsu_dcu_miss_i[p].paddr[PADDR_W-1:LINE_OFF_W])) begin
            dcu_lsu_miss_o[p].ack  = 1'b1;
            dcu_lsu_miss_o[p].mshr = MSHR_ID_W'(m);
          end
        end
        if (!dcu_lsu_miss_o[p].ack) begin
          for (int m = NUM_MSHR - 1; m >= 0; m--) begin
            if (!taken[m]) begin
              dcu_lsu_miss_o[p].ack  = 1'b1;
              dcu_lsu_miss_o[p].mshr = MSHR_ID_W'(m);
            end
          end
          if (dcu_lsu_miss_o[p].ack) begin
            taken[dcu_lsu_miss_o[p].mshr] = 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // DRAIN AND OWNERSHIP READY
  // ==========================================================================
  logic drain_rand_q;
  logic own_rand_q;

  assign dcu_lsu_drain_ready_o = lsu_dcu_drain_i.urgent || drain_rand_q;
  assign dcu_lsu_own_ready_o   = own_rand_q;

  // ==========================================================================
  // SEQUENTIAL BEHAVIOUR
  // ==========================================================================
  task automatic allocate(line_t line, mesi_e state, bit err, bit has_mshr, int id);
    logic [DC_SET_W-1:0] set;
    int                  way;
    line_event_t         ev;
    set = line[11:LINE_OFF_W];
    // Decisions use the tags as queued events leave them
    way = find_future_way(set, line[PADDR_W-1:12]);
    if (!err && (way < 0)) begin
      way = $urandom % DC_WAYS;
      if ((future_state_q[set][way] != MESI_I) && (($urandom % 100) >= silent_victim_rate)) begin
        push_event(LINE_INVAL, {future_tag_q[set][way], set}, way, MESI_I);
      end
    end
    ev            = '0;
    ev.valid      = 1'b1;
    ev.kind       = LINE_FILL;
    ev.set        = set;
    ev.way        = (way < 0) ? '0 : DC_WAY_W'(way);
    ev.line       = line;
    ev.state      = state;
    ev.mshr_valid = has_mshr;
    ev.mshr       = MSHR_ID_W'(id);
    ev.err        = err;
    event_fifo.push_back(ev);
    apply_future(ev);
  endtask

  line_event_t event_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < DC_SETS; s++) begin
        for (int w = 0; w < DC_WAYS; w++) begin
          state_q[s][w]        = MESI_I;
          tag_q[s][w]          = '0;
          future_state_q[s][w] = MESI_I;
          future_tag_q[s][w]   = '0;
        end
      end
      for (int h = 0; h < (1 << (SETPRED_HASH_W + DC_SET_W)); h++) begin
        pred_q[h] = '0;
      end
      for (int m = 0; m < NUM_MSHR; m++) begin
        mshr_q[m].valid = 1'b0;
      end
      event_fifo.delete();
      own_fifo.delete();
      own_timer.delete();
      event_q      <= '0;
      refuse_q     <= '0;
      a1_q         <= '0;
      a2_q         <= '0;
      drain_rand_q <= 1'b0;
      own_rand_q   <= 1'b0;
    end else begin
      // A1 array read
      a1_q <= lsu_dcu_req_i;
      a2_q <= a1_q;
      for (int p = 0; p < NUM_LS_PIPES; p++) begin
        logic [DC_WAY_W-1:0] way;
        way          = a1_q[p].way_valid ? a1_q[p].way
                                         : pred_q[pred_index(a1_q[p].hash, a1_q[p].set)];
        a2_pred_q[p] <= way;
        a2_bank_q[p] <= !a1_q[p].sta && (($urandom % 100) < bank_rate);
        for (int w = 0; w < DC_WAYS; w++) begin
          a2_tag_q[p][w]   <= tag_q[a1_q[p].set][w];
          a2_state_q[p][w] <= state_q[a1_q[p].set][w];
        end
        if (state_q[a1_q[p].set][way] != MESI_I) begin
          a2_data_q[p] <= read_dw({tag_q[a1_q[p].set][way], a1_q[p].set, a1_q[p].bank, 3'b000});
        end else begin
          a2_data_q[p] <= 64'hdead_beef_dead_beef;
        end
      end

      // Set predictor training on a mispredict
      for (int p = 0; p < NUM_LS_PIPES; p++) begin
        if (lsu_dcu_tag_i[p].valid && dcu_lsu_resp_o[p].set_mispredict) begin
          pred_q[pred_index(a2_q[p].hash, a2_q[p].set)] = dcu_lsu_resp_o[p].way;
        end
      end

      // Accepted misses
      for (int p = 0; p < NUM_LS_PIPES; p++) begin
        if (lsu_dcu_miss_i[p].valid && dcu_lsu_miss_o[p].ack) begin
          int m;
          m = dcu_lsu_miss_o[p].mshr;
          if (!mshr_q[m].valid) begin
            mshr_q[m].valid = 1'b1;
            mshr_q[m].line  = lsu_dcu_miss_i[p].paddr[PADDR_W-1:LINE_OFF_W];
            mshr_q[m].own   = lsu_dcu_miss_i[p].own;
            mshr_q[m].timer = (err_kind(mshr_q[m].line) >= 0) ? err_latency
                                                               : fill_latency + ($urandom % 8);
          end else begin
            mshr_q[m].own = mshr_q[m].own || lsu_dcu_miss_i[p].own;
          end
        end
      end

      // MSHR fills
      for (int m = 0; m < NUM_MSHR; m++) begin
        if (mshr_q[m].valid) begin
          if (mshr_q[m].timer > 0) begin
            mshr_q[m].timer--;
          end else begin
            bit    err;
            mesi_e state;
            err   = (($urandom % 100) < err_rate) || (err_kind(mshr_q[m].line) >= 0);
            err_fills += int'(err_kind(mshr_q[m].line) >= 0);
            state = mshr_q[m].own ? MESI_M
                    : ((($urandom % 100) < shared_rate) ? MESI_S : MESI_E);
            allocate(mshr_q[m].line, state, err, 1'b1, m);
            mshr_q[m].valid = 1'b0;
            fills++;
          end
        end
      end

      // Ownership requests of the SQ head
      if (lsu_dcu_own_i.valid && dcu_lsu_own_ready_o) begin
        own_fifo.push_back(lsu_dcu_own_i.paddr[PADDR_W-1:LINE_OFF_W]);
        own_timer.push_back((err_kind(lsu_dcu_own_i.paddr[PADDR_W-1:LINE_OFF_W]) >= 0)
                            ? err_latency : fill_latency);
      end
      foreach (own_timer[i]) begin
        if (own_timer[i] > 0) begin
          own_timer[i]--;
        end
      end
      if ((own_fifo.size() > 0) && (own_timer[0] == 0)) begin
        line_t line;
        bit    err;
        line = own_fifo.pop_front();
        err  = (err_kind(line) == 0);
        err_fills += int'(err);
        allocate(line, MESI_M, err, 1'b0, 0);
        void'(own_timer.pop_front());
      end

      // Snoops on lines held
      if ((($urandom % 1000) < snoop_rate * 10) && (event_fifo.size() == 0)) begin
        int s;
        int w;
        // The test window covers the first four sets
        s = $urandom % 4;
        w = $urandom % DC_WAYS;
        if (future_state_q[s][w] != MESI_I) begin
          snoops++;
          if ($urandom % 2) begin
            push_event(LINE_INVAL, {future_tag_q[s][w], DC_SET_W'(s)}, w, MESI_I);
          end else begin
            push_event(LINE_DOWNGRADE, {future_tag_q[s][w], DC_SET_W'(s)}, w, MESI_S);
          end
        end
      end

      // Drains must land in a way that holds their line in M or E. A drain
      // accepted in the cycle before an event's broadcast is written first.
      if (lsu_dcu_drain_i.valid && dcu_lsu_drain_ready_o) begin
        logic [DC_SET_W-1:0] set;
        set = lsu_dcu_drain_i.paddr[11:LINE_OFF_W];
        if ((tag_q[set][lsu_dcu_drain_i.way] != lsu_dcu_drain_i.paddr[PADDR_W-1:12])
            || !((state_q[set][lsu_dcu_drain_i.way] == MESI_M)
                 || (state_q[set][lsu_dcu_drain_i.way] == MESI_E))) begin
          stale_drains++;
          errors++;
          $error("dcache: drain to %0h into way %0d that does not own the line",
                 lsu_dcu_drain_i.paddr, lsu_dcu_drain_i.way);
        end
        state_q[set][lsu_dcu_drain_i.way] = MESI_M;
        if ((future_tag_q[set][lsu_dcu_drain_i.way] == lsu_dcu_drain_i.paddr[PADDR_W-1:12])
            && (future_state_q[set][lsu_dcu_drain_i.way] == MESI_E)) begin
          future_state_q[set][lsu_dcu_drain_i.way] = MESI_M;
        end
        for (int b = 0; b < 8; b++) begin
          if (lsu_dcu_drain_i.mask[b]) begin
            mem[{16'h0, lsu_dcu_drain_i.paddr} + b] = lsu_dcu_drain_i.data[b*8 +: 8];
          end
        end
      end

      // Broadcast one event a cycle and apply it to the tags
      if (event_fifo.size() > 0) begin
        line_event_t ev;
        ev = event_fifo.pop_front();
        if (!ev.err) begin
          if (ev.kind == LINE_INVAL) begin
            state_q[ev.set][ev.way] = MESI_I;
          end else begin
            tag_q[ev.set][ev.way]   = ev.line[PADDR_W-1:12];
            state_q[ev.set][ev.way] = ev.state;
          end
        end
        event_q <= ev;
      end else begin
        event_q <= '0;
      end

      for (int p = 0; p < NUM_LS_PIPES; p++) begin
        refuse_q[p] <= (($urandom % 100) < refuse_rate);
      end
      drain_rand_q <= (($urandom % 100) < drain_rate);
      own_rand_q   <= (($urandom % 100) < own_rate);
    end
  end

  assign dcu_lsu_event_o = event_q;

endmodule

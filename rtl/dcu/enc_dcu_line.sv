// Line pipe of the data cache: fills, ownership, atomics, I-cache lines and snoops.
module enc_dcu_line
  import enc_pkg::*;
  import enc_dcu_pkg::*;
(
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  input  logic                                    walk_active_i,
  input  logic                                    walk_done_i,

  // Line states, replacement and arrays
  input  mesi_e [DC_SETS-1:0][DC_WAYS-1:0]        state_i,
  input  logic  [DC_SETS-1:0][PLRU_W-1:0]         plru_i,
  input  logic [TAG_ROW_W-1:0]                    tag_rdata_i,
  input  logic [DC_BANKS-1:0][XLEN-1:0]           bank_rdata_i,
  output logic [TAG_ROW_W-1:0]                    tag_wdata_o,

  // Requesters
  input  logic                                    fill_req_i,
  input  logic [MSHR_ID_W-1:0]                    fill_id_i,
  input  line_addr_t                              fill_line_i,
  input  miss_kind_e                              fill_kind_i,
  input  logic                                    fill_err_i,
  input  logic                                    fill_shared_i,
  input  logic                                    fill_dirty_i,
  input  logic                                    snoop_take_i,
  input  line_addr_t                              snoop_line_i,
  input  own_req_t                                own_i,
  output logic                                    own_ready_o,
  /* verilator lint_off UNUSEDSIGNAL */  // the line pipe needs only the line
  input  atomic_req_t                             atomic_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  iline_req_t                              iline_i,
  output logic                                    iline_ready_o,
  output iline_resp_t                             iline_o,

  // Line pipe stages
  output line_stage_t                             lp0_o,
  output line_stage_t                             lp1_o,
  output logic                                    lp_idle_o,
  output logic                                    lp0_take_fill_o,
  output logic                                    lp0_bank_use_o,
  output logic                                    lp1_bank_use_o,
  output logic                                    lp1_fill_o,
  output mesi_e                                   lp1_fill_state_o,
  output logic                                    lp1_hit_o,
  output logic [DC_WAY_W-1:0]                     lp1_hit_way_o,
  output mesi_e                                   lp1_hit_state_o,
  output logic                                    lp1_read_line_o,
  output logic                                    lp1_evict_o,

  // LP1 outcomes of the other units
  input  logic                                    lock_valid_i,
  input  logic [DC_SET_W-1:0]                     lock_set_i,
  input  logic [DC_WAY_W-1:0]                     lock_way_i,
  input  logic                                    atomic_need_line_i,
  input  logic                                    snoop_state_we_i,
  input  mesi_e                                   snoop_state_i,
  input  logic                                    snoop_bank_read_i,
  input  logic                                    drain_mark_i,
  input  logic [DC_SET_W-1:0]                     drain_set_i,
  input  logic [DC_WAY_W-1:0]                     drain_way_i,

  // MSHRs, miss requests and the eviction buffer
  input  logic [NUM_MSHR-1:0]                     mshr_valid_i,
  input  line_addr_t [NUM_MSHR-1:0]               mshr_line_i,
  input  logic                                    alloc_free_i,
  input  logic [MSHR_ID_W-1:0]                    alloc_id_i,
  output logic                                    alloc_valid_o,
  output line_addr_t                              alloc_line_o,
  output miss_kind_e                              alloc_kind_o,
  input  dc_miss_req_t [NUM_LS_PIPES-1:0]         miss_i,
  input  logic [NUM_LS_PIPES-1:0]                 a3_stale_i,
  input  logic [NUM_LS_PIPES-1:0]                 a3_shared_i,
  output dc_miss_resp_t [NUM_LS_PIPES-1:0]        miss_o,
  output logic                                    fill_done_o,
  output logic                                    fill_reissue_o,
  output logic                                    lp1_upgrade_o,
  input  logic [1:0]                              iline_busy_i,
  output logic                                    iline_miss_o,
  output logic                                    r_open_o,
  input  iline_resp_t                             iline_bus_resp_i,
  input  logic                                    evb_free_i,
  output logic                                    evb_push_o,
  output line_addr_t                              victim_line_o,
  output logic [LINE_BITS-1:0]                    victim_data_o,

  // Line events and bus errors
  output line_event_t                             event_o,
  input  logic                                    wb_error_i,
  input  line_addr_t                              wb_error_line_i,
  output bus_err_t                                bus_err_o
);

  localparam int unsigned PIPES = NUM_LS_PIPES;

  // ==========================================================================
  // DECLARATIONS
  // ==========================================================================
  line_stage_t                              lp0;
  line_stage_t                              lp1_q;
  logic                                     lp_idle;
  logic                                     lp0_take_fill;
  logic                                     lp0_take_own;
  logic                                     lp0_take_iline;
  logic                                     lp0_take_atomic;
  logic                                     lp0_bank_use;
  logic                                     lp1_bank_use;
  logic                                     lp1_fill;
  mesi_e                                    lp1_fill_state;
  logic [DC_WAYS-1:0]                       lp1_hit_ways;
  logic                                     lp1_hit;
  logic [DC_WAY_W-1:0]                      lp1_hit_way;
  mesi_e                                    lp1_hit_state;
  logic                                     lp1_read_line;
  logic                                     lp1_evict;
  logic                                     atomic_wait;
  logic                                     fill_done;
  logic                                     fill_reissue;
  logic                                     iline_miss;
  logic                                     evb_push;
  line_event_t                              event_d;
  line_event_t                              event_q;
  logic [TAG_ROW_W-1:0]                     tag_wdata;
  logic [LINE_BITS-1:0]                     victim_data;
  line_addr_t                               victim_line;

  // I-cache hit sender
  logic                                     iline_capture_q;
  logic                                     iline_send_q;
  logic                                     r_open_q;       // RREADY, low while sending
  logic [BEAT_W-1:0]                        iline_beat_q;
  logic                                     iline_buf_q;
  logic [LINE_BITS-1:0]                     iline_data_q;

  assign lp0_o            = lp0;
  assign lp1_o            = lp1_q;
  assign lp_idle_o        = lp_idle;
  assign lp0_take_fill_o  = lp0_take_fill;
  assign lp0_bank_use_o   = lp0_bank_use;
  assign lp1_bank_use_o   = lp1_bank_use;
  assign lp1_fill_o       = lp1_fill;
  assign lp1_fill_state_o = lp1_fill_state;
  assign lp1_hit_o        = lp1_hit;
  assign lp1_hit_way_o    = lp1_hit_way;
  assign lp1_hit_state_o  = lp1_hit_state;
  assign lp1_read_line_o  = lp1_read_line;
  assign lp1_evict_o      = lp1_evict;
  assign tag_wdata_o      = tag_wdata;
  assign fill_done_o      = fill_done;
  assign fill_reissue_o   = fill_reissue;
  assign iline_miss_o     = iline_miss;
  assign r_open_o         = r_open_q;
  assign evb_push_o       = evb_push;
  assign victim_line_o    = victim_line;
  assign victim_data_o    = victim_data;

  // ==========================================================================
  // HELPERS
  // ==========================================================================
  function automatic logic [DC_WAY_W-1:0] plru_victim(logic [PLRU_W-1:0] tree);
    logic [DC_WAY_W-1:0] way;
    way[2] = tree[0];
    way[1] = tree[1 + way[2]];
    way[0] = tree[3 + {way[2], way[1]}];
    return way;
  endfunction

  function automatic logic [DC_TAG_W-1:0] row_tag(logic [TAG_ROW_W-1:0] row,
                                                  logic [DC_WAY_W-1:0] way);
    return row[way*DC_TAG_W+:DC_TAG_W];
  endfunction

  // ==========================================================================
  // LINE PIPE SELECT (LP0)
  // ==========================================================================
  // LP0 reads copy 0 of the tags and, for a fill, the victim's data on the
  // edge that ends it. LP1 writes on the next edge. A new op only enters LP0
  // while LP1 is empty, because the tag RAMs have one port.
  logic [DC_SET_W-1:0]   fill_set;
  logic [DC_WAYS-1:0]    fill_set_valid;
  logic [DC_WAY_W-1:0]   fill_victim;

  assign lp_idle  = walk_done_i && (lp1_q.op == LP_NONE);
  assign fill_set = fill_line_i[DC_SET_W-1:0];

  always_comb begin
    for (int w = 0; w < DC_WAYS; w++) begin
      fill_set_valid[w] = (state_i[fill_set][w] != MESI_I);
    end
    fill_victim = plru_victim(plru_i[fill_set]);
    // The line of an AMO between its read and its write is never the victim
    if (lock_valid_i && lock_set_i == fill_set && lock_way_i == fill_victim) begin
      fill_victim[0] = ~fill_victim[0];
    end
    for (int w = DC_WAYS - 1; w >= 0; w--) begin
      if (!fill_set_valid[w]) begin
        fill_victim = DC_WAY_W'(w);
      end
    end
  end

  // A fill that installs waits for a free eviction buffer entry whatever its
  // victim, so the victim's state stays off this path.
  assign lp0_take_fill  = lp_idle && !snoop_take_i && fill_req_i
                          && (fill_err_i || fill_kind_i == MISS_UPGRADE || evb_free_i);
  assign lp0_take_own   = lp_idle && !snoop_take_i && !lp0_take_fill && own_i.valid;

  always_comb begin
    atomic_wait = 1'b0;
    for (int i = 0; i < NUM_MSHR; i++) begin
      atomic_wait |= mshr_valid_i[i] && (mshr_line_i[i] == atomic_i.paddr[PADDR_W-1:LINE_OFF_W]);
    end
  end

  assign lp0_take_atomic = lp_idle && !snoop_take_i && !lp0_take_fill && !lp0_take_own
                           && atomic_i.valid && !atomic_wait;
  assign lp0_take_iline  = lp_idle && !snoop_take_i && !lp0_take_fill && !lp0_take_own
                           && !lp0_take_atomic && iline_i.valid
                           && !iline_capture_q && !iline_send_q
                           && !iline_busy_i[iline_i.buf_id];

  always_comb begin
    lp0        = '0;
    lp0.op     = LP_NONE;
    lp0.kind   = MISS_READ;
    if (snoop_take_i) begin
      lp0.op     = LP_SNOOP;
      lp0.line   = snoop_line_i;
    end else if (lp0_take_fill) begin
      lp0.op     = (fill_kind_i == MISS_UPGRADE && !fill_err_i) ? LP_UPGRADE : LP_FILL;
      lp0.line   = fill_line_i;
      lp0.way    = fill_victim;
      lp0.mshr   = fill_id_i;
      lp0.err    = fill_err_i;
      lp0.shared = fill_shared_i;
      lp0.dirty  = fill_dirty_i;
      lp0.kind   = fill_kind_i;
    end else if (lp0_take_own) begin
      lp0.op     = LP_OWN;
      lp0.line   = own_i.paddr[PADDR_W-1:LINE_OFF_W];
    end else if (lp0_take_atomic) begin
      lp0.op     = LP_ATOMIC;
      lp0.line   = atomic_i.paddr[PADDR_W-1:LINE_OFF_W];
    end else if (lp0_take_iline) begin
      lp0.op     = LP_ILINE;
      lp0.line   = iline_i.line;
      lp0.buf_id = iline_i.buf_id;
    end
    lp0.set = lp0.line[DC_SET_W-1:0];
  end

  assign lp0_bank_use = (lp0.op == LP_FILL) && !lp0.err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lp1_q      <= '0;
      lp1_q.op   <= LP_NONE;
      lp1_q.kind <= MISS_READ;
    end else begin
      lp1_q <= lp0;
    end
  end

  assign iline_ready_o = lp0_take_iline;

  // ==========================================================================
  // LINE PIPE LOOKUP AND WRITE (LP1)
  // ==========================================================================
  logic [DC_TAG_W-1:0] lp1_tag;
  mesi_e [DC_WAYS-1:0] lp0_states;
  mesi_e [DC_WAYS-1:0] lp1_states_q;

  assign lp1_tag = lp1_q.line[LINE_W-1:DC_SET_W];

  // The line states of the op's set are registered at the end of LP0, so
  // LP1 starts from flops. A drain is the only writer of line states while
  // LP1 is empty, so a drain of the LP0 cycle is merged in.
  always_comb begin
    lp0_states = state_i[lp0.set];
    if (drain_mark_i && drain_set_i == lp0.set) begin
      lp0_states[drain_way_i] = MESI_M;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lp1_states_q <= {DC_WAYS{MESI_I}};
    end else if (lp0.op != LP_NONE) begin
      lp1_states_q <= lp0_states;
    end
  end

  always_comb begin
    lp1_hit_way = '0;
    for (int w = 0; w < DC_WAYS; w++) begin
      lp1_hit_ways[w] = (lp1_states_q[w] != MESI_I) &&
          (row_tag(tag_rdata_i, DC_WAY_W'(w)) == lp1_tag);
    end
    lp1_hit = |lp1_hit_ways;
    for (int w = DC_WAYS - 1; w >= 0; w--) begin
      if (lp1_hit_ways[w]) begin
        lp1_hit_way = DC_WAY_W'(w);
      end
    end
    lp1_hit_state = lp1_states_q[lp1_hit_way];
  end

  assign lp1_fill      = (lp1_q.op == LP_FILL) && !lp1_q.err;
  assign lp1_bank_use  = lp1_fill || (lp1_q.op == LP_ILINE) || (lp1_q.op == LP_ATOMIC)
                         || (lp1_q.op == LP_SNOOP);
  assign lp1_read_line = ((lp1_q.op == LP_ILINE) && lp1_hit) || snoop_bank_read_i;

  always_comb begin
    if (lp1_q.kind == MISS_READ && lp1_q.shared) begin
      lp1_fill_state = MESI_S;
    end else if (lp1_q.dirty) begin
      lp1_fill_state = MESI_M;
    end else begin
      lp1_fill_state = MESI_E;
    end
  end

  // New tag row: the row read in LP0 with the victim's tag replaced
  always_comb begin
    tag_wdata = tag_rdata_i;
    tag_wdata[lp1_q.way*DC_TAG_W +: DC_TAG_W] = lp1_tag;
    if (walk_active_i) begin
      tag_wdata = '0;
    end
  end

  // Dirty victim to the eviction buffer
  always_comb begin
    for (int b = 0; b < DC_BANKS; b++) begin
      victim_data[b*XLEN+:XLEN] = bank_rdata_i[b];
    end
    victim_line = {row_tag(tag_rdata_i, lp1_q.way), lp1_q.set};
  end

  assign evb_push = lp1_fill && (lp1_states_q[lp1_q.way] == MESI_M);
  assign lp1_evict = lp1_fill && (lp1_states_q[lp1_q.way] != MESI_I);

  // Ownership and MSHR outcomes of LP1
  logic                 own_join;
  logic [MSHR_ID_W-1:0] own_join_id;
  logic                 own_need_alloc;
  logic                 own_alloc;

  always_comb begin
    own_join    = 1'b0;
    own_join_id = '0;
    for (int i = 0; i < NUM_MSHR; i++) begin
      if (mshr_valid_i[i] && (mshr_line_i[i] == lp1_q.line)) begin
        own_join    = 1'b1;
        own_join_id = MSHR_ID_W'(i);
      end
    end
  end

  assign own_need_alloc = (((lp1_q.op == LP_OWN)
                            && !(lp1_hit && lp1_hit_state inside {MESI_E, MESI_M}))
                           || atomic_need_line_i)
                          && !own_join;
  assign own_alloc      = own_need_alloc && alloc_free_i;

  assign own_ready_o = (lp1_q.op == LP_OWN) && (!own_need_alloc || alloc_free_i);

  // An upgrade that finds its line in E or M completes as it is, because a
  // ReadUnique would refill the line over the stores drained into it. The
  // load pipes refuse the A3 request that would send such a CleanUnique, so
  // this only guards the data.
  assign fill_done    = (lp1_q.op == LP_FILL) || ((lp1_q.op == LP_UPGRADE) && lp1_hit);
  assign fill_reissue = (lp1_q.op == LP_UPGRADE) && !lp1_hit;
  assign lp1_upgrade_o = (lp1_q.op == LP_UPGRADE) && lp1_hit && (lp1_hit_state == MESI_S);
  assign iline_miss   = (lp1_q.op == LP_ILINE) && !lp1_hit;


  // ==========================================================================
  // LINE EVENTS
  // ==========================================================================
  always_comb begin
    event_d        = '0;
    event_d.kind   = LINE_FILL;
    event_d.state  = MESI_I;
    event_d.set    = lp1_q.set;
    event_d.line   = lp1_q.line;
    event_d.mshr   = lp1_q.mshr;
    unique case (lp1_q.op)
      LP_FILL: begin
        event_d.valid      = 1'b1;
        event_d.way        = lp1_q.way;
        event_d.state      = lp1_q.err ? MESI_I : lp1_fill_state;
        event_d.mshr_valid = 1'b1;
        event_d.err        = lp1_q.err;
      end
      LP_UPGRADE: begin
        event_d.valid      = fill_done;
        event_d.way        = lp1_hit_way;
        event_d.state      = (lp1_hit_state == MESI_S) ? MESI_E : lp1_hit_state;
        event_d.mshr_valid = 1'b1;
      end
      LP_OWN: begin
        event_d.valid      = lp1_hit && (lp1_hit_state inside {MESI_E, MESI_M});
        event_d.way        = lp1_hit_way;
        event_d.state      = lp1_hit_state;
      end
      LP_SNOOP: begin
        event_d.valid      = snoop_state_we_i && (snoop_state_i inside {MESI_S, MESI_I});
        event_d.kind       = (snoop_state_i == MESI_I) ? LINE_INVAL : LINE_DOWNGRADE;
        event_d.way        = lp1_hit_way;
        event_d.state      = snoop_state_i;
      end
      default: begin
        event_d.valid = 1'b0;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q       <= '0;
      event_q.kind  <= LINE_FILL;
      event_q.state <= MESI_I;
    end else begin
      event_q <= event_d;
    end
  end

  assign event_o = event_q;


  // ==========================================================================
  // I-CACHE HIT SENDER
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iline_capture_q <= 1'b0;
      iline_send_q    <= 1'b0;
      r_open_q        <= 1'b1;
      iline_beat_q    <= '0;
      iline_buf_q     <= 1'b0;
    end else begin
      iline_capture_q <= (lp1_q.op == LP_ILINE) && lp1_hit;
      if (lp1_q.op == LP_ILINE) begin
        iline_buf_q <= lp1_q.buf_id;
      end
      if (iline_capture_q) begin
        iline_send_q <= 1'b1;
        r_open_q     <= 1'b0;
        iline_beat_q <= '0;
      end else if (iline_send_q) begin
        iline_beat_q <= iline_beat_q + 1'b1;
        if (iline_beat_q == BEAT_W'(LINE_BEATS - 1)) begin
          iline_send_q <= 1'b0;
          r_open_q     <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (iline_capture_q) begin
      iline_data_q <= victim_data;
    end
  end

  always_comb begin
    if (iline_send_q) begin
      iline_o        = '0;
      iline_o.valid  = 1'b1;
      iline_o.buf_id = iline_buf_q;
      iline_o.beat   = iline_beat_q;
      iline_o.data   = iline_data_q[iline_beat_q*AXI_DATA_W +: AXI_DATA_W];
      iline_o.last   = (iline_beat_q == BEAT_W'(LINE_BEATS - 1));
    end else begin
      iline_o = iline_bus_resp_i;
    end
  end


  // ==========================================================================
  // MISS REQUESTS (A3)
  // ==========================================================================
  // One MSHR is allocated a cycle: LP1 ownership first, then pipe 0, then
  // pipe 1. A later request to the line allocated in the same cycle joins it.
  // An ownership or atomic op in LP1 keeps the cycle's allocation whether or
  // not it needs it, and a pipe request to its line is refused, so the pipes
  // never wait for the LP1 tag compare.
  logic lp1_alloc_slot;

  assign lp1_alloc_slot = (lp1_q.op == LP_OWN) || (lp1_q.op == LP_ATOMIC);

  always_comb begin
    logic       taken;
    logic       taken_by_pipe;
    line_addr_t taken_line;

    alloc_valid_o = own_alloc;
    alloc_line_o  = lp1_q.line;
    alloc_kind_o  = (lp1_hit && lp1_hit_state == MESI_S) ? MISS_UPGRADE : MISS_UNIQUE;
    taken         = lp1_alloc_slot;
    taken_by_pipe = 1'b0;
    taken_line    = lp1_q.line;

    for (int p = 0; p < PIPES; p++) begin
      line_addr_t line;
      logic       joins;
      logic       refused;
      logic [MSHR_ID_W-1:0] join_id;

      line    = miss_i[p].paddr[PADDR_W-1:LINE_OFF_W];
      joins   = 1'b0;
      join_id = '0;
      for (int i = 0; i < NUM_MSHR; i++) begin
        if (mshr_valid_i[i] && mshr_line_i[i] == line) begin
          joins   = 1'b1;
          join_id = MSHR_ID_W'(i);
        end
      end
      refused = taken && !taken_by_pipe && (taken_line == line) && !joins;
      if (taken_by_pipe && taken_line == line) begin
        joins   = 1'b1;
        join_id = alloc_id_i;
      end

      miss_o[p].ack  = 1'b0;
      miss_o[p].mshr = join_id;
      if (miss_i[p].valid && walk_done_i && !a3_stale_i[p] && !refused) begin
        if (joins) begin
          miss_o[p].ack = 1'b1;
        end else if (!taken && alloc_free_i) begin
          miss_o[p].ack  = 1'b1;
          miss_o[p].mshr = alloc_id_i;
          taken         = 1'b1;
          taken_by_pipe = 1'b1;
          taken_line    = line;
          alloc_valid_o = 1'b1;
          alloc_line_o  = line;
          if (!miss_i[p].own) begin
            alloc_kind_o = MISS_READ;
          end else if (a3_shared_i[p]) begin
            alloc_kind_o = MISS_UPGRADE;
          end else begin
            alloc_kind_o = MISS_UNIQUE;
          end
        end
      end
    end
  end


  // ==========================================================================
  // BUS ERRORS
  // ==========================================================================
  // An MSHR that the SQ head's ownership request started or joined serves a
  // completed store, which is lost when the MSHR ends with an error.
  logic [NUM_MSHR-1:0]  head_store_q;
  logic                 store_error;
  logic                 store_error_pending_q;
  line_addr_t           store_error_line_q;
  logic                 head_mark;
  logic [MSHR_ID_W-1:0] head_mark_id;

  assign head_mark    = (lp1_q.op == LP_OWN) && !(lp1_hit && lp1_hit_state inside {MESI_E, MESI_M})
                        && (own_join || own_alloc);
  assign head_mark_id = own_join ? own_join_id : alloc_id_i;
  always_comb begin
    store_error = 1'b0;
    for (int i = 0; i < NUM_MSHR; i++) begin
      store_error |= (lp1_q.op == LP_FILL) && lp1_q.err && head_store_q[i]
                     && (lp1_q.mshr == MSHR_ID_W'(i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_store_q          <= '0;
      store_error_pending_q <= 1'b0;
      store_error_line_q    <= '0;
    end else begin
      for (int i = 0; i < NUM_MSHR; i++) begin
        if (alloc_valid_o && alloc_free_i && alloc_id_i == MSHR_ID_W'(i)) begin
          head_store_q[i] <= 1'b0;
        end
        if (head_mark && head_mark_id == MSHR_ID_W'(i)) begin
          head_store_q[i] <= 1'b1;
        end
      end

      // A WriteBack error takes the output first, and a store error waits
      if (store_error_pending_q && !wb_error_i) begin
        store_error_pending_q <= 1'b0;
      end
      if (store_error && !(store_error_pending_q && wb_error_i)) begin
        store_error_pending_q <= 1'b1;
        store_error_line_q    <= lp1_q.line;
      end
    end
  end

  always_comb begin
    bus_err_o = '0;
    if (wb_error_i) begin
      bus_err_o.valid     = 1'b1;
      bus_err_o.writeback = 1'b1;
      bus_err_o.paddr     = {wb_error_line_i, {LINE_OFF_W{1'b0}}};
    end else if (store_error_pending_q) begin
      bus_err_o.valid     = 1'b1;
      bus_err_o.paddr     = {store_error_line_q, {LINE_OFF_W{1'b0}}};
    end
  end

endmodule

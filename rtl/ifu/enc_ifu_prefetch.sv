// Instruction prefetch: translate and check a hinted or next line, probe the tags, fill a miss ahead of fetch.
module enc_ifu_prefetch
  import enc_pkg::*;
  import enc_ifu_pkg::*;
(
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  input  prefetch_t                                   hint_i,
  input  logic                                        next_valid_i,
  input  vline_t                                      next_line_i,
  input  logic                                        restart_i,
  input  logic                                        sfence_i,
  input  logic                                        fence_i,
  input  logic                                        slot_i,
  input  logic                                        f1_valid_i,
  input  logic                                        f1_move_i,
  input  ic_row_t                                     f1_row_i,
  input  logic                                        turn_i,
  input  logic                                        page_valid_i,
  input  logic           [VADDR_W-1:12]               page_vpn_i,
  input  logic           [PPN_W-1:0]                  page_ppn_i,
  output vaddr_t                                      lookup_addr_o,
  input  logic                                        translate_i,
  input  logic                                        known_i,
  input  logic                                        fault_i,
  input  logic                                        no_exec_i,
  input  logic           [PPN_W-1:0]                  ppn_i,
  output logic                                        probe_o,
  output logic                                        reread_o,
  output ic_row_t                                     probe_row_o,
  input  ic_tag_t        [ IC_WAYS-1:0]               tag_i,
  output pmp_req_t                                    pmp_o,
  input  logic           [FETCH_GRANULES-1:0]         pmp_fault_i,
  input  miss_state_e    [NUM_MISS-1:0]               miss_state_i,
  input  line_t          [NUM_MISS-1:0]               miss_line_i,
  input  logic           [NUM_MISS-1:0][IC_WAY_W-1:0] miss_way_i,
  input  logic           [NUM_MISS-1:0]               miss_prefetch_i,
  input  logic                                        miss_done_i,
  input  logic                                        demand_alloc_i,
  input  logic                                        demand_wait_i,
  output logic                                        alloc_o,
  output logic                                        alloc_next_o,
  output line_t                                       alloc_line_o,
  output logic           [IC_WAY_W-1:0]               alloc_way_o,
  output prefetch_drop_t                              drop_o
);

  logic clear;

  // Redirects and both fences throw away every candidate not yet allocated
  assign clear = restart_i || sfence_i || fence_i;

  // ==========================================================================
  // PENDING CANDIDATE
  // ==========================================================================
  // One next line and one hint wait side by side, each replaced by the
  // newest of its kind, and P0 takes the next line first. The BPU repeats a
  // target around a loop, so a hint for a pending line is merged with it.
  logic   next_wait_q;
  vline_t next_wait_line_q;
  logic   hint_wait_q;
  vline_t hint_wait_line_q;
  vline_t hint_line;
  logic   pick_next;
  logic   pending;
  vline_t pending_line;
  logic   merge;
  logic   load_next;
  logic   load_hint;
  logic   same_page;
  logic   p1_q;
  logic   p2_q;
  logic   p0;
  logic   f1_free;
  logic   f1_held;
  logic   fill_quiet;

  assign hint_line = hint_i.addr[VADDR_W-1:LINE_OFF_W];
  assign merge = (hint_wait_q && (hint_line == hint_wait_line_q))
                 || (next_wait_q && (hint_line == next_wait_line_q));
  assign load_next = next_valid_i && !clear;
  assign load_hint = hint_i.valid && !merge && !clear;
  assign pick_next = next_wait_q;
  assign pending = next_wait_q || hint_wait_q;
  assign pending_line = pick_next ? next_wait_line_q : hint_wait_line_q;

  // Outside its turn at the ITLB a candidate may only use the page of the
  // last chunk F0 issued, held in F1's registers
  assign same_page = page_valid_i && (pending_line[VADDR_W-1:12] == page_vpn_i);

  // A probe beside a chunk that F1 holds overwrites the array output F1
  // compares, so F1's row is read again in P1 and F1 stays put until then.
  // No buffer may be requesting or filling, so that no fill writes the
  // arrays in that cycle.
  always_comb begin
    fill_quiet = 1'b1;
    for (int index = 0; index < NUM_MISS; index++) begin
      if (miss_state_i[index] inside {MISS_REQUEST, MISS_FILL}) begin
        fill_quiet = 1'b0;
      end
    end
  end

  assign f1_free = !f1_valid_i || f1_move_i;
  assign f1_held = f1_valid_i && !f1_move_i && fill_quiet;
  assign p0 = pending && slot_i && (f1_free || f1_held) && (turn_i || !translate_i || same_page)
              && !clear && !p1_q && !p2_q;
  assign lookup_addr_o = {pending_line, LINE_OFF_W'(0)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_wait_q <= 1'b0;
      hint_wait_q <= 1'b0;
    end else if (clear) begin
      next_wait_q <= 1'b0;
      hint_wait_q <= 1'b0;
    end else begin
      if (load_next) begin
        next_wait_q <= 1'b1;
      end else if (p0 && pick_next) begin
        next_wait_q <= 1'b0;
      end
      if (load_hint) begin
        hint_wait_q <= 1'b1;
      end else if (p0 && !pick_next) begin
        hint_wait_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_next) begin
      next_wait_line_q <= next_line_i;
    end
    if (load_hint) begin
      hint_wait_line_q <= hint_line;
    end
  end

  // ==========================================================================
  // P0: ITLB LOOKUP AND TAG READ
  // ==========================================================================
  // The lookup never raises the ITLB's miss request, which only F0 drives
  logic             above_range;
  logic             p0_itlb_miss;
  logic             p0_no_exec;
  logic             p0_other;
  logic [PPN_W-1:0] ppn;

  assign above_range  = pending_line[VADDR_W-1:PADDR_W] != '0;
  assign p0_itlb_miss = turn_i && translate_i && !known_i;
  assign p0_no_exec   = turn_i && translate_i && known_i && no_exec_i;
  assign p0_other     = translate_i ? (turn_i && known_i && fault_i && !no_exec_i) : above_range;
  assign probe_o      = p0 && !p0_itlb_miss && !p0_no_exec && !p0_other;
  assign ppn          = !translate_i ? pending_line[PADDR_W-1:12] : (turn_i ? ppn_i : page_ppn_i);
  assign probe_row_o  = reread_o ? f1_row_i : {ppn[0], pending_line[11:LINE_OFF_W], LINE_CHUNK_W'(0)};

  // ==========================================================================
  // P1: TAG COMPARE, PMP AND I/O
  // ==========================================================================
  logic                next_q;
  line_t               line_q;
  logic                hit;
  logic                io;
  logic                refused;
  logic                pass;
  logic [IC_WAY_W-1:0] victim_q;
  logic [IC_WAY_W-1:0] victim;
  logic [IC_WAY_W-1:0] way_q;
  logic                reread_q;
  logic                wait_p2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_q     <= 1'b0;
      reread_q <= 1'b0;
    end else begin
      p1_q     <= probe_o;
      reread_q <= probe_o && f1_valid_i && !f1_move_i;
    end
  end

  assign reread_o = reread_q;

  always_ff @(posedge clk_i) begin
    if (probe_o) begin
      next_q <= pick_next;
      line_q <= {ppn, pending_line[11:LINE_OFF_W]};
    end
  end

  assign pmp_o.valid = p1_q;
  assign pmp_o.paddr = {line_q, LINE_OFF_W'(0)};

  always_comb begin
    hit    = 1'b0;
    victim = victim_q;
    for (int way = IC_WAYS - 1; way >= 0; way--) begin
      if (tag_i[way].valid && (tag_i[way].tag == ic_tag_of(line_q))) begin
        hit = 1'b1;
      end
      if (!tag_i[way].valid) begin
        victim = IC_WAY_W'(way);
      end
    end
  end

  // The MMU's answer also refuses I/O space, which is told apart here. A
  // fill that ends in P1 may have written the line after P0 read the tags.
  assign io      = {line_q, LINE_OFF_W'(0)} < IO_LIMIT;
  assign refused = !io && (pmp_fault_i != '0);
  assign pass    = p1_q && !clear && !io && !refused && !hit && !miss_done_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_q <= 1'b0;
    end else begin
      p2_q <= pass || wait_p2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass) begin
      way_q <= victim;
    end
  end

  // ==========================================================================
  // P2: ALLOCATION
  // ==========================================================================
  // A prefetch leaves the buffers to demand misses first: it needs an idle
  // buffer, no other prefetch buffer in use (an error one included), no
  // demand miss allocating and none waiting. Until then the candidate waits
  // here, and a fill of its line in the meantime ends it as cached.
  logic                busy_line;
  logic                any_idle;
  logic                prefetch_busy;
  logic                allowed;
  logic [IC_WAY_W-1:0] way;

  always_comb begin
    busy_line     = 1'b0;
    any_idle      = 1'b0;
    prefetch_busy = 1'b0;
    way           = way_q;
    for (int index = 0; index < NUM_MISS; index++) begin
      if ((miss_state_i[index] != MISS_IDLE) && (miss_line_i[index] == line_q)) begin
        busy_line = 1'b1;
      end
      if (miss_state_i[index] == MISS_IDLE) begin
        any_idle = 1'b1;
      end
      if (miss_prefetch_i[index] && (miss_state_i[index] != MISS_IDLE)) begin
        prefetch_busy = 1'b1;
      end
    end
    // Two fills in one set must not share a way
    for (int index = 0; index < NUM_MISS; index++) begin
      if ((miss_state_i[index] inside {MISS_REQUEST, MISS_FILL}) && (ic_set_of(
              miss_line_i[index]
          ) == ic_set_of(
              line_q
          )) && (miss_way_i[index] == way)) begin
        way = way + 1'b1;
      end
    end
  end

  assign allowed = any_idle && !prefetch_busy && !demand_alloc_i && !demand_wait_i;
  assign alloc_o = p2_q && !clear && !busy_line && allowed;
  assign wait_p2 = p2_q && !clear && !busy_line && !allowed;
  assign alloc_next_o = next_q;
  assign alloc_line_o = line_q;
  assign alloc_way_o = way;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_q <= '0;
    end else if (alloc_o) begin
      victim_q <= victim_q + 1'b1;
    end
  end

  // ==========================================================================
  // OUTCOMES
  // ==========================================================================
  always_comb begin
    drop_o           = '0;
    drop_o.itlb_miss = p0 && p0_itlb_miss;
    drop_o.no_exec   = p0 && p0_no_exec;
    drop_o.pmp       = p1_q && !clear && refused;
    drop_o.cached    = (p1_q && !clear && !io && !refused && hit)
                       || (p2_q && !clear && busy_line);
    drop_o.other[0]  = p0 && p0_other;
    drop_o.other[1]  = (p1_q && (clear || io || (!refused && !hit && miss_done_i))) || (p2_q && clear);
    drop_o.other[2]  = next_wait_q && !(p0 && pick_next) && (clear || load_next);
    drop_o.other[3]  = hint_wait_q && !(p0 && !pick_next) && (clear || load_hint);
    drop_o.other[4]  = next_valid_i && clear;
    drop_o.other[5]  = hint_i.valid && clear;
  end

endmodule

// Instruction buffer and D1 extraction of three instructions a cycle into the D2 register.
module enc_idu_fetch_buffer
  import enc_pkg::*;
  import enc_idu_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_ni,

  input  logic          kill_i,           // drop everything, including this cycle's packet
  input  fetch_packet_t fetch_i,
  input  logic          fetch_valid_i,
  output logic          fetch_ready_o,

  input  logic          d2_accept_i,      // D2 hands its instructions on this cycle
  output fetch_inst_t [DECODE_WIDTH-1:0] d2_inst_o,
  output logic [IBUF_IDX_W:0]            count_o
);

  // Fields that steer extraction, kept apart from the packet data
  typedef struct packed {
    logic [HALF_W-1:0]       first;
    logic [HALF_W:0]         last;
    logic                    exc_valid;
    logic                    pred_taken;
    logic [HALF_W-1:0]       pred_half;
    logic                    follows;
    logic                    pmp_cut;
    logic [CHUNK_HALVES-1:0] wide;       // halfword opens a 32-bit instruction
  } steer_t;

  // ==========================================================================
  // BUFFER STATE
  // ==========================================================================
  fetch_entry_t [IBUF_DEPTH-1:0] entry_q;
  steer_t [IBUF_DEPTH-1:0]       steer_q;
  logic [IBUF_IDX_W-1:0]         head_q;
  logic [IBUF_DEPTH-1:0]         head_select_q;   // one-hot copy of head_q
  logic [IBUF_IDX_W-1:0]         tail_q;
  logic [IBUF_DEPTH:0]           fill_q;          // packets held, one-hot
  logic [HALF_W-1:0]             offset_q;        // next halfword to extract in the head
  logic                          prev_valid_q;
  logic [CHUNK_W-1:0]            follow_chunk_q;  // chunk after the last packet
  logic                          prev_full_q;     // last packet ran to the chunk end
  logic [IBUF_DEPTH:0]           fill_next;
  logic                          ready_q;

  // Ready is a flop, low in reset, so no packet is taken while in reset
  assign fetch_ready_o = ready_q;

  always_comb begin
    count_o = '0;
    for (int i = 0; i <= IBUF_DEPTH; i++) begin
      if (fill_q[i]) begin
        count_o |= (IBUF_IDX_W + 1)'(i);
      end
    end
  end

  // ==========================================================================
  // PACKET WRITE
  // ==========================================================================
  logic         push;
  fetch_entry_t incoming;
  steer_t       incoming_steer;

  assign push = fetch_valid_i && fetch_ready_o && !kill_i;

  always_comb begin
    incoming             = '0;
    incoming.chunk       = fetch_i.pc[VADDR_W-1:4];
    incoming.data        = fetch_i.data;
    incoming.first       = fetch_i.first[3:1];
    incoming.last        = fetch_i.last[4:1];
    incoming.exc         = fetch_i.exc;
    incoming.pred_taken  = fetch_i.pred_taken;
    incoming.pred_half   = fetch_i.pred_offset[3:1];
    incoming.pred_kind   = fetch_i.pred_kind;
    incoming.pred_target = fetch_i.pred_target;
    incoming.meta        = fetch_i.meta;
    incoming.sdt_taken   = fetch_i.sdt_taken;
    incoming.follows     = prev_valid_q && prev_full_q && (fetch_i.first == 4'd0)
                           && (fetch_i.pc[VADDR_W-1:4] == follow_chunk_q);
    incoming.pmp_cut     = fetch_i.pmp_cut;
  end

  always_comb begin
    incoming_steer            = '0;
    incoming_steer.first      = incoming.first;
    incoming_steer.last       = incoming.last;
    incoming_steer.exc_valid  = incoming.exc.valid;
    incoming_steer.pred_taken = incoming.pred_taken;
    incoming_steer.pred_half  = incoming.pred_half;
    incoming_steer.follows    = incoming.follows;
    incoming_steer.pmp_cut    = incoming.pmp_cut;
    for (int h = 0; h < CHUNK_HALVES; h++) begin
      incoming_steer.wide[h] = (incoming.data[16*h+:2] == 2'b11);
    end
  end

  // ==========================================================================
  // EXTRACTION WINDOW
  // ==========================================================================
  fetch_entry_t                  head_entry;
  fetch_entry_t                  next_entry;
  fetch_entry_t                  stored_head;
  steer_t                        stored_head_steer;
  steer_t                        stored_next_steer;
  steer_t                        head_steer;
  steer_t                        next_steer;
  logic [IBUF_DEPTH-1:0]         next_select;
  logic                          arriving;
  logic                          empty;
  logic                          single;
  logic                          have_head;
  logic                          have_next;
  logic                          joined;
  logic [WINDOW_W-1:0]           head_end;
  logic [WINDOW_W-1:0]           next_end;
  logic [WINDOW_W-1:0]           limit;
  logic [WINDOW_W-1:0]           start;
  logic [(1 << WINDOW_W)-1:0][15:0] window;
  logic [(1 << WINDOW_W)-1:0]       window_wide;

  // The arriving packet stands in for the head or next packet while the
  // buffer holds fewer than two, so extraction sees what it would see a cycle
  // later without the bypass. It is still written at tail_q and retired by
  // the pops below. The kill is left out: it clears D2 and the pointers.
  assign stored_head = entry_q[head_q];
  assign next_select = {head_select_q[IBUF_DEPTH-2:0], head_select_q[IBUF_DEPTH-1]};
  assign arriving    = fetch_valid_i && ready_q;
  assign empty       = fill_q[0];
  assign single      = fill_q[1];
  assign head_entry  = empty ? incoming : stored_head;
  assign next_entry  = single ? incoming : entry_q[head_q + 1'b1];
  assign have_head   = !empty || arriving;
  assign have_next   = !(fill_q[0] || fill_q[1]) || (single && arriving);
  assign joined      = have_next && next_steer.follows;
  assign head_end    = WINDOW_W'(head_steer.last);
  assign next_end    = WINDOW_W'(CHUNK_HALVES) + WINDOW_W'(next_steer.last);
  assign limit       = joined ? next_end : head_end;
  // The steering fields are read through the one-hot head, because the
  // binary head pointer also selects the wide packet data and its fan-out
  // is too slow for the extraction chain.
  always_comb begin
    stored_head_steer = '0;
    stored_next_steer = '0;
    for (int i = 0; i < IBUF_DEPTH; i++) begin
      stored_head_steer |= steer_q[i] & {$bits(steer_t) {head_select_q[i]}};
      stored_next_steer |= steer_q[i] & {$bits(steer_t) {next_select[i]}};
    end
  end

  assign head_steer = empty ? incoming_steer : stored_head_steer;
  assign next_steer = single ? incoming_steer : stored_next_steer;

  // offset_q is zero while the buffer is empty, keep its compare off the port
  always_comb begin
    if (empty) begin
      start = WINDOW_W'(incoming_steer.first);
    end else if (offset_q > stored_head_steer.first) begin
      start = WINDOW_W'(offset_q);
    end else begin
      start = WINDOW_W'(stored_head_steer.first);
    end
  end

  // Halfwords past the second chunk read as zero
  always_comb begin
    window      = '0;
    window_wide = '0;
    for (int h = 0; h < CHUNK_HALVES; h++) begin
      window[h]                     = head_entry.data[16*h+:16];
      window[h + CHUNK_HALVES]      = next_entry.data[16*h+:16];
      window_wide[h]                = head_steer.wide[h];
      window_wide[h + CHUNK_HALVES] = next_steer.wide[h];
    end
  end

  // ==========================================================================
  // SLOT EXTRACTION
  // ==========================================================================
  fetch_inst_t [DECODE_WIDTH-1:0] extract;
  logic [DECODE_WIDTH-1:0][15:0]  parcel;
  logic [WINDOW_W-1:0]            consumed;

  always_comb begin
    logic                live;
    logic [WINDOW_W-1:0] position;
    logic [15:0]         low_half;
    logic [15:0]         high_half;
    logic                wide;
    logic [WINDOW_W-1:0] stop_at;
    logic                in_next;
    logic [HALF_W-1:0]   half;
    logic                straddle;
    logic                can_wait;
    /* verilator lint_off UNUSEDSIGNAL */ // data and chaining bits come from the window
    fetch_entry_t        packet;
    steer_t              steer;
    /* verilator lint_on UNUSEDSIGNAL */

    extract  = '0;
    parcel   = '0;
    live     = have_head;
    position = start;
    consumed = start;

    for (int k = 0; k < DECODE_WIDTH; k++) begin
      low_half  = window[position];
      high_half = window[position + 1'b1];
      wide      = window_wide[position];
      stop_at   = position + (wide ? WINDOW_W'(2) : WINDOW_W'(1));
      in_next   = position[HALF_W];
      half      = position[HALF_W-1:0];
      packet    = in_next ? next_entry : head_entry;
      steer     = in_next ? next_steer : head_steer;
      straddle  = !in_next && wide && (half == HALF_W'(CHUNK_HALVES - 1));
      can_wait  = in_next ? (next_steer.last == (HALF_W + 1)'(CHUNK_HALVES) || next_steer.pmp_cut)
                          : ((head_steer.last == (HALF_W + 1)'(CHUNK_HALVES) || head_steer.pmp_cut)
                             && !have_next);

      parcel[k]              = low_half;
      extract[k].pc          = {packet.chunk, half, 1'b0};
      extract[k].raw         = wide ? {high_half, low_half} : {16'b0, low_half};
      extract[k].rvc         = !wide;
      extract[k].meta           = packet.meta;
      extract[k].meta.sdt_taken = packet.sdt_taken[half];
      extract[k].pred_kind   = packet.pred_kind;
      extract[k].pred_target = packet.pred_target;
      extract[k].pred_pc     = {packet.chunk, packet.pred_half, 1'b0};

      if (live && position < limit) begin
        if (steer.exc_valid) begin
          // Faulting packet: one carrier, the rest of the packet is dropped
          extract[k].valid = 1'b1;
          extract[k].exc   = packet.exc;
          live             = 1'b0;
          consumed         = in_next ? next_end : head_end;
        end else if (stop_at > limit) begin
          if (steer.pmp_cut && !in_next && have_next) begin
            // The upper half sits in the refused granule, so the instruction
            // takes the fault of the packet behind. That packet stays in the
            // buffer and its own carrier follows on a path the trap flushes.
            extract[k].valid       = 1'b1;
            extract[k].exc         = next_entry.exc;
            extract[k].exc_tval_hi = 1'b1;
            extract[k].refetch     = !next_steer.exc_valid;
            consumed               = limit;
          end else if (!can_wait) begin
            // Cut off by a taken prediction: fetch again from this pc
            extract[k].valid   = 1'b1;
            extract[k].refetch = 1'b1;
            consumed           = limit;
          end
          live = 1'b0;
        end else if (straddle && next_steer.exc_valid) begin
          extract[k].valid       = 1'b1;
          extract[k].exc         = next_entry.exc;
          extract[k].exc_tval_hi = 1'b1;
          live                   = 1'b0;
          consumed               = next_end;
        end else begin
          extract[k].valid = 1'b1;
          consumed         = stop_at;
          if (straddle && next_steer.pred_taken && next_steer.pred_half == '0) begin
            // Prediction on the second half of a straddling instruction
            extract[k].pred_kind   = next_entry.pred_kind;
            extract[k].pred_target = next_entry.pred_target;
            extract[k].pred_pc     = {next_entry.chunk, next_entry.pred_half, 1'b0};
            extract[k].pred_taken  = 1'b1;
            live                   = 1'b0;
            consumed               = next_end;
          end else if (steer.pred_taken && (steer.pred_half == half
              || (wide && !straddle && steer.pred_half == half + 1'b1))) begin
            // Predicted taken: the rest of the packet is not on the path
            extract[k].pred_taken = 1'b1;
            live                  = 1'b0;
            consumed              = (in_next || straddle) ? next_end : head_end;
          end
        end
      end else begin
        live = 1'b0;
      end
      position = stop_at;
    end
  end

  // RVC expansion
  logic [DECODE_WIDTH-1:0][31:0]  expanded;
  logic [DECODE_WIDTH-1:0]        expand_illegal;
  fetch_inst_t [DECODE_WIDTH-1:0] slot;

  for (genvar k = 0; k < DECODE_WIDTH; k++) begin : g_expand
    enc_idu_expand u_expand (
      .parcel_i  (parcel[k]),
      .inst_o    (expanded[k]),
      .illegal_o (expand_illegal[k])
    );
  end

  always_comb begin
    slot = extract;
    for (int k = 0; k < DECODE_WIDTH; k++) begin
      slot[k].inst        = extract[k].rvc ? expanded[k] : extract[k].raw;
      slot[k].rvc_illegal = extract[k].rvc && expand_illegal[k];
    end
  end

  // ==========================================================================
  // CONSUMPTION
  // ==========================================================================
  logic                           advance;
  logic                           d2_load;
  logic [DECODE_WIDTH-1:0]        d2_valid_q;
  fetch_inst_t [DECODE_WIDTH-1:0] d2_data_q;
  logic                  pop_head;
  logic                  pop_next;
  logic [1:0]            pops;
  logic [HALF_W-1:0]     offset_next;
  logic [IBUF_DEPTH-1:0] head_select_next;

  assign d2_load          = !d2_valid_q[0] || d2_accept_i;
  assign advance          = have_head && d2_load;
  assign pop_head         = consumed >= head_end;
  assign pop_next         = joined && consumed >= next_end;
  assign pops             = {1'b0, pop_head} + {1'b0, pop_next};

  // The count is kept one-hot, so the pops shift it instead of passing an
  // adder and a compare at the end of the extraction path
  always_comb begin
    logic [1:0] removed;
    removed = advance ? pops : 2'd0;
    unique case ({
      push, removed
    })
      {1'b1, 2'd0}:                fill_next = fill_q << 1;
      {1'b0, 2'd1}, {1'b1, 2'd2}:  fill_next = fill_q >> 1;
      {1'b0, 2'd2}:                fill_next = fill_q >> 2;
      default:                     fill_next = fill_q;
    endcase
  end

  always_comb begin
    case (pops)
      2'd1:    head_select_next = next_select;
      2'd2:    head_select_next = {next_select[IBUF_DEPTH-2:0], next_select[IBUF_DEPTH-1]};
      default: head_select_next = head_select_q;
    endcase
  end

  always_comb begin
    if (pop_next || (pop_head && !joined)) begin
      offset_next = '0;
    end else begin
      // Within the joined packet, the low bits are the offset in it
      offset_next = consumed[HALF_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q         <= '0;
      head_select_q  <= IBUF_DEPTH'(1);
      tail_q         <= '0;
      fill_q         <= (IBUF_DEPTH + 1)'(1);
      ready_q        <= 1'b0;
      offset_q       <= '0;
      prev_valid_q   <= 1'b0;
      follow_chunk_q <= '0;
      prev_full_q    <= 1'b0;
    end else if (kill_i) begin
      head_q         <= '0;
      head_select_q  <= IBUF_DEPTH'(1);
      tail_q         <= '0;
      fill_q         <= (IBUF_DEPTH + 1)'(1);
      ready_q        <= 1'b1;
      offset_q       <= '0;
      prev_valid_q   <= 1'b0;
    end else begin
      if (push) begin
        tail_q         <= tail_q + 1'b1;
        prev_valid_q   <= 1'b1;
        follow_chunk_q <= incoming.chunk + 1'b1;
        prev_full_q    <= (incoming.last == (HALF_W + 1)'(CHUNK_HALVES)) && !incoming.exc.valid;
      end
      if (advance) begin
        head_q        <= head_q + IBUF_IDX_W'(pops);
        head_select_q <= head_select_next;
        offset_q      <= offset_next;
      end
      fill_q  <= fill_next;
      ready_q <= !fill_next[IBUF_DEPTH];
    end
  end

  // Packet storage is not reset
  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[tail_q] <= incoming;
      steer_q[tail_q] <= incoming_steer;
    end
  end

  // ==========================================================================
  // D2 REGISTER
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d2_valid_q <= '0;
    end else if (kill_i) begin
      d2_valid_q <= '0;
    end else if (d2_load) begin
      for (int k = 0; k < DECODE_WIDTH; k++) begin
        d2_valid_q[k] <= advance && slot[k].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (d2_load && advance) begin
      d2_data_q <= slot;
    end
  end

  always_comb begin
    d2_inst_o = d2_data_q;
    for (int k = 0; k < DECODE_WIDTH; k++) begin
      d2_inst_o[k].valid = d2_valid_q[k];
    end
  end

endmodule

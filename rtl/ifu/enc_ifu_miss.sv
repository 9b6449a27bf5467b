// Two I-cache miss buffers: line requests to the DCU and fills into the arrays.
module enc_ifu_miss
  import enc_pkg::*;
  import enc_ifu_pkg::*;
(
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  input  logic                                        alloc_i,
  input  line_t                                       alloc_line_i,
  input  logic           [IC_WAY_W-1:0]               alloc_way_i,
  input  logic                                        alloc_prefetch_i,
  input  logic                                        kill_prefetch_i,
  input  logic                                        clear_errors_i,
  input  logic           [NUM_MISS-1:0]               consume_i,
  output miss_state_e    [NUM_MISS-1:0]               state_o,
  output line_t          [NUM_MISS-1:0]               line_o,
  output logic           [NUM_MISS-1:0][IC_WAY_W-1:0] way_o,
  output logic           [NUM_MISS-1:0]               prefetch_o,
  output logic                                        free_o,
  output logic                                        idle_o,
  output logic                                        done_o,
  output iline_req_t                                  iline_o,
  input  logic                                        iline_ready_i,
  input  iline_resp_t                                 iline_resp_i,
  output logic                                        tag_write_o,
  output ic_tag_write_t                               tag_write_data_o,
  output logic                                        data_write_o,
  output ic_data_write_t                              data_write_data_o
);

  miss_state_e [NUM_MISS-1:0]               state_q;
  line_t       [NUM_MISS-1:0]               line_q;
  logic        [NUM_MISS-1:0][IC_WAY_W-1:0] way_q;
  logic        [NUM_MISS-1:0]               alloc;
  logic        [NUM_MISS-1:0]               request;
  logic        [NUM_MISS-1:0]               sent;
  logic        [NUM_MISS-1:0]               beat;
  logic        [NUM_MISS-1:0]               finish;
  logic                                     select;
  logic                                     shown_valid_q;
  logic                                     shown_q;
  logic        [NUM_MISS-1:0]               error_q;
  logic        [NUM_MISS-1:0]               prefetch_q;
  logic        [NUM_MISS-1:0]               kill_q;
  logic        [NUM_MISS-1:0]               killed;

  assign state_o = state_q;
  assign line_o  = line_q;
  assign way_o   = way_q;

  // A prefetch is killed from the cycle of the fence on, that cycle's beat included
  always_comb begin
    for (int index = 0; index < NUM_MISS; index++) begin
      killed[index] = prefetch_q[index] && (kill_q[index] || kill_prefetch_i)
                      && (state_q[index] inside {MISS_REQUEST, MISS_FILL});
    end
  end

  assign prefetch_o = prefetch_q;

  // ==========================================================================
  // ALLOCATION
  // ==========================================================================
  always_comb begin
    alloc = '0;
    if (alloc_i) begin
      if (state_q[0] == MISS_IDLE) begin
        alloc[0] = 1'b1;
      end else if (state_q[1] == MISS_IDLE) begin
        alloc[1] = 1'b1;
      end
    end
  end

  assign free_o = (state_q[0] == MISS_IDLE) || (state_q[1] == MISS_IDLE);
  // A killed prefetch writes nothing, so it does not hold up the FENCE.I walk
  assign idle_o = (!(state_q[0] inside {MISS_REQUEST, MISS_FILL}) || killed[0])
                  && (!(state_q[1] inside {MISS_REQUEST, MISS_FILL}) || killed[1]);

  // ==========================================================================
  // LINE REQUEST
  // ==========================================================================
  always_comb begin
    for (int index = 0; index < NUM_MISS; index++) begin
      request[index] = (state_q[index] == MISS_REQUEST);
    end
    // A request once shown stays on the channel until it is taken
    select         = shown_valid_q ? shown_q : !request[0];
    iline_o        = '0;
    iline_o.valid  = request != '0;
    iline_o.buf_id = select;
    iline_o.line   = line_q[select];
  end

  // Kept apart from the request so the ready does not loop back into it
  always_comb begin
    sent         = '0;
    sent[select] = (request != '0) && iline_ready_i;
  end

  // ==========================================================================
  // FILL
  // ==========================================================================
  logic resp_buf;

  assign resp_buf = iline_resp_i.buf_id;

  always_comb begin
    beat                         = '0;
    beat[resp_buf]               = iline_resp_i.valid && (state_q[resp_buf] == MISS_FILL);
    finish                       = beat & {NUM_MISS{iline_resp_i.last}};
    done_o                       = finish != '0;

    // The way is invalidated on the first beat, before its data is
    // overwritten, and set valid again only by a clean last beat
    data_write_o                 = (beat & ~killed) != '0;
    data_write_data_o.way        = IC_WAYS'(1) << way_q[resp_buf];
    data_write_data_o.row        = {ic_set_of(line_q[resp_buf]), iline_resp_i.beat};
    data_write_data_o.value      = iline_resp_i.data;

    tag_write_o                  = ((beat & ~killed) != '0)
                                   && ((iline_resp_i.beat == '0) || iline_resp_i.last);
    tag_write_data_o.way         = IC_WAYS'(1) << way_q[resp_buf];
    tag_write_data_o.set         = ic_set_of(line_q[resp_buf]);
    tag_write_data_o.value.valid = iline_resp_i.last && !iline_resp_i.err && !error_q[resp_buf];
    tag_write_data_o.value.tag   = ic_tag_of(line_q[resp_buf]);
  end

  // ==========================================================================
  // STATE
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int index = 0; index < NUM_MISS; index++) begin
        state_q[index] <= MISS_IDLE;
      end
      error_q    <= '0;
      prefetch_q <= '0;
      kill_q     <= '0;
    end else begin
      for (int index = 0; index < NUM_MISS; index++) begin
        unique case (state_q[index])
          MISS_IDLE: begin
            if (alloc[index]) begin
              state_q[index]    <= MISS_REQUEST;
              error_q[index]    <= 1'b0;
              prefetch_q[index] <= alloc_prefetch_i;
              kill_q[index]     <= 1'b0;
            end
          end
          MISS_REQUEST: begin
            kill_q[index] <= killed[index];
            if (sent[index]) begin
              state_q[index] <= MISS_FILL;
            end
          end
          MISS_FILL: begin
            kill_q[index] <= killed[index];
            if (beat[index] && iline_resp_i.err) begin
              error_q[index] <= 1'b1;
            end
            // A killed line leaves no error behind, because no fetch asked for it
            if (finish[index]) begin
              state_q[index] <= ((iline_resp_i.err || error_q[index]) && !killed[index]) ? MISS_ERROR
                                                                                       : MISS_IDLE;
            end
          end
          MISS_ERROR: begin
            if (consume_i[index] || clear_errors_i) begin
              state_q[index] <= MISS_IDLE;
            end
          end
          default: begin
            state_q[index] <= MISS_IDLE;
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_valid_q <= 1'b0;
      shown_q       <= 1'b0;
    end else begin
      shown_valid_q <= iline_o.valid && !iline_ready_i;
      shown_q       <= select;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < NUM_MISS; index++) begin
      if (alloc[index]) begin
        line_q[index] <= alloc_line_i;
        way_q[index]  <= alloc_way_i;
      end
    end
  end

endmodule

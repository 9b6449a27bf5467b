// Miss status registers, I-cache line reads and the AR and R channels.
module enc_dcu_mshr
  import enc_pkg::*;
  import enc_dcu_pkg::*;
(
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic                                walk_done_i,

  // Allocation, one a cycle
  input  logic                                alloc_valid_i,
  input  line_addr_t                          alloc_line_i,
  input  miss_kind_e                          alloc_kind_i,
  output logic                                alloc_free_o,
  output logic [MSHR_ID_W-1:0]                alloc_id_o,

  // Entries seen by the lookups in the top
  output logic [NUM_MSHR-1:0]                 entry_valid_o,
  output logic [NUM_MSHR-1:0]                 entry_arrived_o,
  output line_addr_t [NUM_MSHR-1:0]           entry_line_o,

  // Completed misses towards the line pipe
  output logic                                fill_req_o,
  output logic [MSHR_ID_W-1:0]                fill_id_o,
  output line_addr_t                          fill_line_o,
  output miss_kind_e                          fill_kind_o,
  output logic                                fill_err_o,
  output logic                                fill_shared_o,
  output logic                                fill_dirty_o,
  input  logic                                fill_take_i,
  input  logic [MSHR_ID_W-1:0]                fill_read_id_i,
  output logic [LINE_BITS-1:0]                fill_read_data_o,
  input  logic                                fill_done_i,
  input  logic                                fill_reissue_i,
  input  logic [MSHR_ID_W-1:0]                fill_done_id_i,

  // Reads held behind the eviction buffer
  input  logic [NUM_EVB-1:0]                  evb_valid_i,
  input  line_addr_t [NUM_EVB-1:0]            evb_line_i,

  // I-cache misses sent as ReadOnce
  input  logic                                iline_miss_i,
  input  logic                                iline_miss_buf_i,
  input  line_addr_t                          iline_miss_line_i,
  output logic [1:0]                          iline_busy_o,
  output iline_resp_t                         iline_resp_o,

  // I/O reads, one at a time
  input  logic                                io_read_i,
  input  paddr_t                              io_addr_i,
  input  logic [2:0]                          io_size_i,
  output logic                                io_r_valid_o,
  output logic                                io_r_err_o,

  // AR and R
  output logic                                axi_arvalid_o,
  input  logic                                axi_arready_i,
  output logic [AXI_ID_W-1:0]                 axi_arid_o,
  output logic [AXI_ADDR_W-1:0]               axi_araddr_o,
  output logic [3:0]                          axi_arsnoop_o,
  output logic [7:0]                          axi_arlen_o,
  output logic [2:0]                          axi_arsize_o,
  output logic [3:0]                          axi_arcache_o,
  output logic [1:0]                          axi_ardomain_o,
  input  logic                                r_open_i,      // low while the line pipe sends an I-cache hit
  input  logic                                axi_rvalid_i,
  output logic                                axi_rready_o,
  input  logic [AXI_ID_W-1:0]                 axi_rid_i,
  input  logic [AXI_DATA_W-1:0]               axi_rdata_i,
  input  logic [3:0]                          axi_rresp_i,
  input  logic                                axi_rlast_i,
  output logic                                axi_rack_o
);

  // ==========================================================================
  // ENTRIES
  // ==========================================================================
  typedef struct packed {
    logic                                     valid;
    line_addr_t                               line;
    miss_kind_e                               kind;
    logic                                     sent;
    logic                                     arrived;
    logic                                     in_pipe;
    logic [BEAT_W-1:0]                        beat;
    logic                                     err;
    logic                                     shared;
    logic                                     dirty;
  } entry_t;

  entry_t [NUM_MSHR-1:0]                      entry_q;
  logic [NUM_MSHR-1:0][LINE_BEATS-1:0][AXI_DATA_W-1:0] data_q;

  // I-cache ReadOnce buffers
  logic [1:0]                                 iline_valid_q;
  logic [1:0]                                 iline_sent_q;
  line_addr_t [1:0]                           iline_line_q;

  // ==========================================================================
  // FREE ENTRY
  // ==========================================================================
  always_comb begin
    alloc_free_o = 1'b0;
    alloc_id_o   = '0;
    for (int i = NUM_MSHR - 1; i >= 0; i--) begin
      if (!entry_q[i].valid) begin
        alloc_free_o = 1'b1;
        alloc_id_o   = MSHR_ID_W'(i);
      end
    end
  end

  for (genvar i = 0; i < NUM_MSHR; i++) begin : g_view
    assign entry_valid_o[i]   = entry_q[i].valid;
    assign entry_arrived_o[i] = entry_q[i].arrived;
    assign entry_line_o[i]  = entry_q[i].line;
  end

  // ==========================================================================
  // EVICTION BUFFER HOLD
  // ==========================================================================
  function automatic logic evb_holds(line_addr_t line, logic [NUM_EVB-1:0] valid,
                                     line_addr_t [NUM_EVB-1:0] lines);
    logic hit;
    hit = 1'b0;
    for (int e = 0; e < NUM_EVB; e++) begin
      hit |= valid[e] && (lines[e] == line);
    end
    return hit;
  endfunction

  logic [NUM_MSHR-1:0] mshr_ready;
  logic [1:0]          iline_ready;

  for (genvar i = 0; i < NUM_MSHR; i++) begin : g_ready
    assign mshr_ready[i] = entry_q[i].valid && !entry_q[i].sent && !evb_holds(
        entry_q[i].line, evb_valid_i, evb_line_i
    );
  end

  for (genvar b = 0; b < 2; b++) begin : g_iline_ready
    assign iline_ready[b] = iline_valid_q[b] && !iline_sent_q[b] && !evb_holds(
        iline_line_q[b], evb_valid_i, evb_line_i
    );
  end

  // ==========================================================================
  // AR CHANNEL
  // ==========================================================================
  logic                   ar_load;
  logic                   ar_pick_mshr;
  logic [MSHR_ID_W-1:0]   ar_mshr;
  logic                   ar_pick_iline;
  logic                   ar_iline_buf;
  logic                   ar_pick_io;
  logic                   io_sent_q;
  line_addr_t             ar_line;
  miss_kind_e             ar_kind;

  always_comb begin
    ar_pick_io   = io_read_i && !io_sent_q;
    ar_pick_mshr = 1'b0;
    ar_mshr      = '0;
    ar_line      = '0;
    ar_kind      = MISS_READ;
    for (int i = NUM_MSHR - 1; i >= 0; i--) begin
      if (mshr_ready[i]) begin
        ar_pick_mshr = 1'b1;
        ar_mshr      = MSHR_ID_W'(i);
        ar_line      = entry_q[i].line;
        ar_kind      = entry_q[i].kind;
      end
    end
    if (ar_pick_io) begin
      ar_pick_mshr = 1'b0;
    end
    ar_pick_iline = !ar_pick_io && !ar_pick_mshr && (|iline_ready);
    ar_iline_buf  = !iline_ready[0];
  end

  assign ar_load = walk_done_i && (!axi_arvalid_o || axi_arready_i)
                   && (ar_pick_io || ar_pick_mshr || ar_pick_iline);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_arvalid_o  <= 1'b0;
      axi_arid_o     <= '0;
      axi_araddr_o   <= '0;
      axi_arsnoop_o  <= '0;
      axi_arlen_o    <= '0;
      axi_arsize_o   <= '0;
      axi_arcache_o  <= '0;
      axi_ardomain_o <= '0;
    end else if (ar_load) begin
      axi_arvalid_o  <= 1'b1;
      axi_arlen_o    <= LEN_LINE;
      axi_arsize_o   <= SIZE_BEAT;
      axi_arcache_o  <= CACHE_WRITE_BACK;
      axi_ardomain_o <= DOMAIN_INNER;
      if (ar_pick_io) begin
        axi_arid_o     <= AXI_ID_IO;
        axi_araddr_o   <= io_addr_i;
        axi_arsnoop_o  <= ARSNOOP_READ_NO_SNOOP;
        axi_arlen_o    <= '0;
        axi_arsize_o   <= io_size_i;
        axi_arcache_o  <= CACHE_DEVICE;
        axi_ardomain_o <= DOMAIN_SYSTEM;
      end else if (ar_pick_mshr) begin
        axi_arid_o   <= AXI_ID_W'(ar_mshr);
        axi_araddr_o <= {ar_line, {LINE_OFF_W{1'b0}}};
        unique case (ar_kind)
          MISS_UNIQUE:  axi_arsnoop_o <= ARSNOOP_READ_UNIQUE;
          MISS_UPGRADE: axi_arsnoop_o <= ARSNOOP_CLEAN_UNIQUE;
          default:      axi_arsnoop_o <= ARSNOOP_READ_NSD;
        endcase
      end else begin
        axi_arid_o    <= ar_iline_buf ? AXI_ID_ICACHE1 : AXI_ID_ICACHE0;
        axi_araddr_o  <= {iline_line_q[ar_iline_buf], {LINE_OFF_W{1'b0}}};
        axi_arsnoop_o <= ARSNOOP_READ_ONCE;
      end
    end else if (axi_arready_i) begin
      axi_arvalid_o <= 1'b0;
    end
  end

  // ==========================================================================
  // R CHANNEL
  // ==========================================================================
  logic r_is_mshr;
  logic r_is_iline;
  logic r_fire;
  logic r_error;

  assign r_is_mshr  = axi_rid_i < AXI_ID_W'(NUM_MSHR);
  assign r_is_iline = (axi_rid_i == AXI_ID_ICACHE0) || (axi_rid_i == AXI_ID_ICACHE1);

  // I-cache beats pass straight through, so R waits while the line pipe is
  // sending a hit to the same port. Every ID waits, which keeps RREADY a
  // flop and independent of the beat on R.
  assign axi_rready_o = r_open_i;
  assign r_fire       = axi_rvalid_i && axi_rready_o;
  assign r_error      = axi_rresp_i[RESP_ERROR];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_rack_o <= 1'b0;
    end else begin
      axi_rack_o <= r_fire && axi_rlast_i;
    end
  end

  // I/O read
  assign io_r_valid_o   = r_fire && (axi_rid_i == AXI_ID_IO) && axi_rlast_i;
  assign io_r_err_o     = r_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_sent_q <= 1'b0;
    end else if (ar_load && ar_pick_io) begin
      io_sent_q <= 1'b1;
    end else if (!io_read_i) begin
      io_sent_q <= 1'b0;
    end
  end

  // I-cache beats
  logic [BEAT_W-1:0] iline_beat_q[2];

  always_comb begin
    iline_resp_o        = '0;
    iline_resp_o.valid  = r_fire && r_is_iline;
    iline_resp_o.buf_id = (axi_rid_i == AXI_ID_ICACHE1);
    iline_resp_o.beat   = iline_beat_q[axi_rid_i == AXI_ID_ICACHE1];
    iline_resp_o.data   = axi_rdata_i;
    iline_resp_o.last   = axi_rlast_i;
    iline_resp_o.err    = r_error;
  end

  // ==========================================================================
  // ENTRY UPDATE
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else begin
      for (int i = 0; i < NUM_MSHR; i++) begin
        if (ar_load && ar_pick_mshr && (ar_mshr == MSHR_ID_W'(i))) begin
          entry_q[i].sent <= 1'b1;
        end

        if (r_fire && r_is_mshr && (axi_rid_i == AXI_ID_W'(i))) begin
          entry_q[i].beat <= entry_q[i].beat + 1'b1;
          entry_q[i].err  <= entry_q[i].err | r_error;
          if (axi_rlast_i) begin
            entry_q[i].arrived <= 1'b1;
            entry_q[i].shared  <= axi_rresp_i[RRESP_IS_SHARED];
            entry_q[i].dirty   <= axi_rresp_i[RRESP_PASS_DIRTY];
          end
        end

        if (fill_take_i && (fill_id_o == MSHR_ID_W'(i))) begin
          entry_q[i].in_pipe <= 1'b1;
        end

        if (fill_done_i && (fill_done_id_i == MSHR_ID_W'(i))) begin
          entry_q[i] <= '0;
        end

        // CleanUnique found its line gone: read it again with ReadUnique
        if (fill_reissue_i && (fill_done_id_i == MSHR_ID_W'(i))) begin
          entry_q[i].kind    <= MISS_UNIQUE;
          entry_q[i].sent    <= 1'b0;
          entry_q[i].arrived <= 1'b0;
          entry_q[i].in_pipe <= 1'b0;
          entry_q[i].beat    <= '0;
          entry_q[i].err     <= 1'b0;
          entry_q[i].shared  <= 1'b0;
          entry_q[i].dirty   <= 1'b0;
        end

        if (alloc_valid_i && alloc_free_o && (alloc_id_o == MSHR_ID_W'(i))) begin
          entry_q[i]       <= '0;
          entry_q[i].valid <= 1'b1;
          entry_q[i].line  <= alloc_line_i;
          entry_q[i].kind  <= alloc_kind_i;
        end
      end
    end
  end

  // Fill data is not reset
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NUM_MSHR; i++) begin
      if (r_fire && axi_rid_i == AXI_ID_W'(i)) begin
        data_q[i][entry_q[i].beat] <= axi_rdata_i;
      end
    end
  end

  // ==========================================================================
  // FILL REQUEST
  // ==========================================================================
  // The pick is registered so that the line pipe starts from flops. It takes
  // the last beat of this cycle into account, so a fill loses no cycle.
  typedef struct packed {
    logic                                     valid;
    logic [MSHR_ID_W-1:0]                     id;
    line_addr_t                               line;
    miss_kind_e                               kind;
    logic                                     err;
    logic                                     shared;
    logic                                     dirty;
  } fill_pick_t;

  fill_pick_t pick_d;
  fill_pick_t pick_q;

  always_comb begin
    pick_d      = '0;
    pick_d.kind = MISS_READ;
    for (int i = NUM_MSHR - 1; i >= 0; i--) begin
      logic last_beat;
      last_beat = r_fire && r_is_mshr && axi_rlast_i && (axi_rid_i == AXI_ID_W'(i));
      if (entry_q[i].valid && !entry_q[i].in_pipe && (entry_q[i].arrived || last_beat)
          && !(fill_take_i && pick_q.id == MSHR_ID_W'(i))) begin
        pick_d.valid  = 1'b1;
        pick_d.id     = MSHR_ID_W'(i);
        pick_d.line   = entry_q[i].line;
        pick_d.kind   = entry_q[i].kind;
        pick_d.err    = entry_q[i].err || (last_beat && r_error);
        pick_d.shared = last_beat ? axi_rresp_i[RRESP_IS_SHARED] : entry_q[i].shared;
        pick_d.dirty  = last_beat ? axi_rresp_i[RRESP_PASS_DIRTY] : entry_q[i].dirty;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q      <= '0;
      pick_q.kind <= MISS_READ;
    end else begin
      pick_q <= pick_d;
    end
  end

  assign fill_req_o    = pick_q.valid;
  assign fill_id_o     = pick_q.id;
  assign fill_line_o   = pick_q.line;
  assign fill_kind_o   = pick_q.kind;
  assign fill_err_o    = pick_q.err;
  assign fill_shared_o = pick_q.shared;
  assign fill_dirty_o  = pick_q.dirty;

  // Six entries behind a 3-bit index: select by compare, not by index
  always_comb begin
    fill_read_data_o = '0;
    for (int i = 0; i < NUM_MSHR; i++) begin
      if (fill_read_id_i == MSHR_ID_W'(i)) begin
        fill_read_data_o = data_q[i];
      end
    end
  end

  // ==========================================================================
  // I-CACHE READONCE BUFFERS
  // ==========================================================================
  assign iline_busy_o = iline_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iline_valid_q   <= '0;
      iline_sent_q    <= '0;
      iline_line_q    <= '0;
      iline_beat_q[0] <= '0;
      iline_beat_q[1] <= '0;
    end else begin
      if (ar_load && ar_pick_iline) begin
        iline_sent_q[ar_iline_buf] <= 1'b1;
      end
      if (r_fire && r_is_iline) begin
        iline_beat_q[axi_rid_i==AXI_ID_ICACHE1] <= iline_beat_q[axi_rid_i==AXI_ID_ICACHE1] + 1'b1;
        if (axi_rlast_i) begin
          iline_valid_q[axi_rid_i == AXI_ID_ICACHE1] <= 1'b0;
          iline_sent_q[axi_rid_i == AXI_ID_ICACHE1]  <= 1'b0;
          iline_beat_q[axi_rid_i == AXI_ID_ICACHE1]  <= '0;
        end
      end
      if (iline_miss_i) begin
        iline_valid_q[iline_miss_buf_i] <= 1'b1;
        iline_sent_q[iline_miss_buf_i]  <= 1'b0;
        iline_line_q[iline_miss_buf_i]  <= iline_miss_line_i;
      end
    end
  end

endmodule

// L2 and memory model behind the core's AXI4 and ACE port.
module enc_tb_l2
  import enc_pkg::*;
#(
  parameter int unsigned LATENCY = 20
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,

  // AW
  input  logic                  axi_awvalid_i,
  output logic                  axi_awready_o,
  input  logic [AXI_ID_W-1:0]   axi_awid_i,
  input  logic [AXI_ADDR_W-1:0] axi_awaddr_i,
  input  logic [7:0]            axi_awlen_i,
  input  logic [2:0]            axi_awsize_i,
  input  logic [1:0]            axi_awburst_i,
  input  logic [2:0]            axi_awsnoop_i,

  // W
  input  logic                  axi_wvalid_i,
  output logic                  axi_wready_o,
  input  logic [AXI_DATA_W-1:0] axi_wdata_i,
  input  logic [AXI_STRB_W-1:0] axi_wstrb_i,
  input  logic                  axi_wlast_i,

  // B
  output logic                  axi_bvalid_o,
  input  logic                  axi_bready_i,
  output logic [AXI_ID_W-1:0]   axi_bid_o,
  output logic [1:0]            axi_bresp_o,
  input  logic                  axi_wack_i,

  // AR
  input  logic                  axi_arvalid_i,
  output logic                  axi_arready_o,
  input  logic [AXI_ID_W-1:0]   axi_arid_i,
  input  logic [AXI_ADDR_W-1:0] axi_araddr_i,
  input  logic [7:0]            axi_arlen_i,
  input  logic [2:0]            axi_arsize_i,
  input  logic [1:0]            axi_arburst_i,
  input  logic [3:0]            axi_arsnoop_i,

  // R
  output logic                  axi_rvalid_o,
  input  logic                  axi_rready_i,
  output logic [AXI_ID_W-1:0]   axi_rid_o,
  output logic [AXI_DATA_W-1:0] axi_rdata_o,
  output logic [3:0]            axi_rresp_o,
  output logic                  axi_rlast_o,
  input  logic                  axi_rack_i,

  // AC
  output logic                  ace_acvalid_o,
  input  logic                  ace_acready_i,
  output logic [AXI_ADDR_W-1:0] ace_acaddr_o,
  output logic [3:0]            ace_acsnoop_o,
  output logic [2:0]            ace_acprot_o,

  // CR
  input  logic                  ace_crvalid_i,
  output logic                  ace_crready_o,
  input  logic [4:0]            ace_crresp_i,

  // CD
  input  logic                  ace_cdvalid_i,
  output logic                  ace_cdready_o,
  input  logic [AXI_DATA_W-1:0] ace_cddata_i,
  input  logic                  ace_cdlast_i,

  // Status
  output int unsigned           outstanding_o,
  output int unsigned           errors_o
);

  localparam logic [1:0] RESP_OKAY   = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [1:0] BURST_WRAP  = 2'b10;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;

  // ==========================================================================
  // SETTINGS
  // ==========================================================================
  typedef struct {
    longint unsigned low;
    longint unsigned high;
    logic [1:0]      resp;
  } error_range_t;

  int unsigned     ready_percent;     // chance of each ready per cycle
  int unsigned     valid_percent;     // chance of presenting a ready response beat
  int unsigned     snoop_period;      // 0 keeps AC idle
  bit              snoop_after_reset; // snoop in the first cycle after reset
  longint unsigned snoop_base;
  longint unsigned snoop_span;
  error_range_t    error_ranges [$];

  initial begin
    if (!$value$plusargs("L2_READY_PCT=%d", ready_percent)) begin
      ready_percent = 70;
    end
    if (!$value$plusargs("L2_VALID_PCT=%d", valid_percent)) begin
      valid_percent = 80;
    end
    if (!$value$plusargs("L2_SNOOP=%d", snoop_period)) begin
      snoop_period = 0;
    end
    snoop_after_reset = $test$plusargs("L2_SNOOP_AFTER_RESET");
    if (!$value$plusargs("L2_SNOOP_BASE=%h", snoop_base)) begin
      snoop_base = 64'h8000_0000;
    end
    if (!$value$plusargs("L2_SNOOP_SPAN=%h", snoop_span)) begin
      snoop_span = 64'h1_0000;
    end

    // Error ranges lie outside the reference simulator's memory map
    if ($test$plusargs("L2_ERRORS")) begin
      error_ranges.push_back('{64'h2000_0000, 64'h2fff_ffff, RESP_DECERR});
      error_ranges.push_back('{64'h9000_0000, 64'h9fff_ffff, RESP_SLVERR});
    end
  end

  function automatic logic [1:0] response(longint unsigned address);
    foreach (error_ranges[i]) begin
      if (address >= error_ranges[i].low && address <= error_ranges[i].high) begin
        return error_ranges[i].resp;
      end
    end
    return RESP_OKAY;
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic longint unsigned beat_address(longint unsigned address, int unsigned beat,
                                                   int unsigned length, logic [1:0] burst);
    longint unsigned base = address & ~(longint'(BEAT_BYTES) - 1);
    longint unsigned span = longint'(BEAT_BYTES) * (longint'(length) + 1);
    if (burst == BURST_WRAP) begin
      return (base & ~(span - 1)) | ((base + longint'(beat * BEAT_BYTES)) & (span - 1));
    end
    return base + longint'(beat * BEAT_BYTES);
  endfunction

  // ==========================================================================
  // TRANSACTIONS
  // ==========================================================================
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    longint unsigned     addr;
    int unsigned         length;
    logic [1:0]          burst;
    longint unsigned     due;
    longint unsigned     accepted;
    logic [1:0]          resp;
  } burst_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } wbeat_t;

  longint unsigned cycle;
  burst_t          reads [$];
  burst_t          writes [$];
  wbeat_t          wbeats [$];
  burst_t          responses [$];
  burst_t          read_active;
  bit              read_busy;
  int unsigned     read_beat;
  int unsigned     rack_owed;
  int unsigned     wack_owed;
  int unsigned     errors;
  longint unsigned read_count;
  longint unsigned read_wait;

  assign outstanding_o = reads.size() + writes.size() + responses.size()
                       + (read_busy ? 1 : 0) + rack_owed + wack_owed;
  assign errors_o      = errors;

  function automatic void complain(string text);
    errors++;
    $display("L2 ERROR cycle %0d: %s", cycle, text);
  endfunction

  // Oldest due transaction of a random ID among those whose first entry is due
  function automatic int pick(const ref burst_t queue [$]);
    int          candidates [$];
    bit [15:0]   seen;
    seen = '0;
    foreach (queue[i]) begin
      if (!seen[queue[i].id]) begin
        seen[queue[i].id] = 1'b1;
        if (queue[i].due <= cycle) begin
          candidates.push_back(i);
        end
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    return candidates[$urandom % candidates.size()];
  endfunction

  function automatic logic [AXI_DATA_W-1:0] read_beat_data(longint unsigned address);
    logic [AXI_DATA_W-1:0] data;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      data[8*b+:8] = enc_tb_pkg::mem_read(address + longint'(b));
    end
    return data;
  endfunction

  // Writes a burst once AW and all of its beats have arrived
  function automatic void retire_writes();
    while (writes.size() != 0 && wbeats.size() >= writes[0].length + 1) begin
      burst_t request = writes.pop_front();
      for (int unsigned beat = 0; beat <= request.length; beat++) begin
        wbeat_t          w = wbeats.pop_front();
        longint unsigned address = beat_address(request.addr, beat, request.length,
                                                request.burst);
        if (w.last != (beat == request.length)) begin
          complain($sformatf("WLAST %0b on beat %0d of a %0d-beat write to %h", w.last, beat,
                             request.length + 1, request.addr));
        end
        if (request.resp == RESP_OKAY) begin
          for (int b = 0; b < BEAT_BYTES; b++) begin
            if (w.strb[b]) begin
              enc_tb_pkg::mem_write(address + longint'(b), w.data[8*b+:8]);
            end
          end
        end
      end
      request.due = cycle + longint'(LATENCY);
      responses.push_back(request);
    end
  endfunction

  // ==========================================================================
  // CHANNELS
  // ==========================================================================
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads.delete();
      writes.delete();
      wbeats.delete();
      responses.delete();
      read_busy     <= 1'b0;
      read_beat     <= 0;
      rack_owed     <= 0;
      wack_owed     <= 0;
      axi_awready_o <= 1'b0;
      axi_wready_o  <= 1'b0;
      axi_arready_o <= 1'b0;
      axi_bvalid_o  <= 1'b0;
      axi_bid_o     <= '0;
      axi_bresp_o   <= RESP_OKAY;
      axi_rvalid_o  <= 1'b0;
      axi_rid_o     <= '0;
      axi_rdata_o   <= '0;
      axi_rresp_o   <= '0;
      axi_rlast_o   <= 1'b0;
    end else begin
      // Address and data acceptance
      if (axi_awvalid_i && axi_awready_o) begin
        automatic burst_t request;
        request.id     = axi_awid_i;
        request.addr   = longint'(axi_awaddr_i);
        request.length = int'(axi_awlen_i);
        request.burst  = axi_awburst_i;
        request.resp   = response(longint'(axi_awaddr_i));
        request.due    = 0;
        writes.push_back(request);
      end
      if (axi_wvalid_i && axi_wready_o) begin
        wbeats.push_back('{axi_wdata_i, axi_wstrb_i, axi_wlast_i});
      end
      retire_writes();
      if (axi_arvalid_i && axi_arready_o) begin
        automatic burst_t request;
        request.id     = axi_arid_i;
        request.addr   = longint'(axi_araddr_i);
        request.length = int'(axi_arlen_i);
        request.burst  = axi_arburst_i;
        request.resp   = response(longint'(axi_araddr_i));
        request.due      = cycle + longint'(LATENCY);
        request.accepted = cycle;
        reads.push_back(request);
      end
      axi_awready_o <= chance(ready_percent);
      axi_wready_o  <= chance(ready_percent);
      axi_arready_o <= chance(ready_percent);

      // Write responses
      if (axi_bvalid_o && axi_bready_i) begin
        axi_bvalid_o <= 1'b0;
      end else if (!axi_bvalid_o && chance(valid_percent)) begin
        automatic int index = pick(responses);
        if (index >= 0) begin
          axi_bvalid_o <= 1'b1;
          axi_bid_o    <= responses[index].id;
          axi_bresp_o  <= responses[index].resp;
          responses.delete(index);
        end
      end

      // Read data, one burst at a time
      if (axi_rvalid_o && axi_rready_i) begin
        axi_rvalid_o <= 1'b0;
        if (axi_rlast_o) begin
          read_busy <= 1'b0;
        end else begin
          read_beat <= read_beat + 1;
        end
      end else if (!axi_rvalid_o && chance(valid_percent)) begin
        automatic int unsigned beat = read_beat;
        automatic bit          present = read_busy;
        if (!read_busy) begin
          automatic int index = pick(reads);
          if (index >= 0) begin
            read_active = reads[index];
            reads.delete(index);
            read_count++;
            read_wait += cycle + 1 - read_active.accepted;
            read_busy <= 1'b1;
            read_beat <= 0;
            beat      = 0;
            present   = 1'b1;
          end
        end
        if (present) begin
          axi_rvalid_o <= 1'b1;
          axi_rid_o    <= read_active.id;
          axi_rdata_o  <= read_beat_data(beat_address(read_active.addr, beat,
                                                      read_active.length, read_active.burst));
          axi_rresp_o  <= {2'b00, read_active.resp};
          axi_rlast_o  <= (beat == read_active.length);
        end
      end

      // ACE acknowledgements, each at least a cycle after its handshake
      if (axi_rack_i && rack_owed == 0) begin
        complain("RACK with no read to acknowledge");
      end
      if (axi_wack_i && wack_owed == 0) begin
        complain("WACK with no write response to acknowledge");
      end
      rack_owed <= rack_owed + ((axi_rvalid_o && axi_rready_i && axi_rlast_o) ? 1 : 0)
                 - ((axi_rack_i && rack_owed != 0) ? 1 : 0);
      wack_owed <= wack_owed + ((axi_bvalid_o && axi_bready_i) ? 1 : 0)
                 - ((axi_wack_i && wack_owed != 0) ? 1 : 0);
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // ==========================================================================
  // SNOOPS
  // ==========================================================================
  typedef enum logic [1:0] {
    SNOOP_IDLE,
    SNOOP_ADDRESS,
    SNOOP_RESPONSE,
    SNOOP_DATA
  } snoop_state_e;

  snoop_state_e    snoop_state;
  int unsigned     snoop_timer;
  int unsigned     snoop_beat;
  bit              snoop_dirty;
  bit              first_cycle;
  longint unsigned snoop_line;

  localparam logic [3:0] SNOOP_KINDS [4] = '{4'b0001, 4'b0010, 4'b1000, 4'b1001};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_state   <= SNOOP_IDLE;
      snoop_timer   <= 0;
      snoop_beat    <= 0;
      snoop_dirty   <= 1'b0;
      first_cycle   <= 1'b1;
      snoop_line    <= 0;
      ace_acvalid_o <= 1'b0;
      ace_acaddr_o  <= '0;
      ace_acsnoop_o <= '0;
      ace_acprot_o  <= '0;
      ace_crready_o <= 1'b0;
      ace_cdready_o <= 1'b0;
    end else begin
      first_cycle   <= 1'b0;
      ace_crready_o <= chance(ready_percent);
      ace_cdready_o <= chance(ready_percent);
      unique case (snoop_state)
        SNOOP_IDLE: begin
          snoop_timer <= snoop_timer + 1;
          if ((snoop_period != 0 && snoop_timer >= snoop_period)
              || (snoop_after_reset && first_cycle)) begin
            automatic longint unsigned line = (snoop_base + longint'($urandom) % snoop_span) & ~64'h3f;
            snoop_line    <= line;
            snoop_timer   <= 0;
            ace_acvalid_o <= 1'b1;
            ace_acaddr_o  <= AXI_ADDR_W'(line);
            ace_acsnoop_o <= SNOOP_KINDS[$urandom % 4];
            snoop_state   <= SNOOP_ADDRESS;
          end
        end
        SNOOP_ADDRESS: begin
          if (ace_acready_i) begin
            ace_acvalid_o <= 1'b0;
            snoop_state   <= SNOOP_RESPONSE;
          end
        end
        SNOOP_RESPONSE: begin
          if (ace_crvalid_i && ace_crready_o) begin
            snoop_dirty <= ace_crresp_i[2];
            snoop_beat  <= 0;
            snoop_state <= ace_crresp_i[0] ? SNOOP_DATA : SNOOP_IDLE;
            if (ace_crresp_i[2] && !ace_crresp_i[0]) begin
              complain("snoop response PassDirty without DataTransfer");
            end
          end
        end
        SNOOP_DATA: begin
          if (ace_cdvalid_i && ace_cdready_o) begin
            if (snoop_dirty) begin
              for (int b = 0; b < BEAT_BYTES; b++) begin
                enc_tb_pkg::mem_write(snoop_line + longint'(snoop_beat * BEAT_BYTES) + longint'(b),
                                      ace_cddata_i[8*b+:8]);
              end
            end
            snoop_beat <= snoop_beat + 1;
            if (ace_cdlast_i != (snoop_beat == LINE_BEATS - 1)) begin
              complain($sformatf("CDLAST %0b on snoop beat %0d", ace_cdlast_i, snoop_beat));
            end
            if (ace_cdlast_i) begin
              snoop_state <= SNOOP_IDLE;
            end
          end
        end
        default: snoop_state <= SNOOP_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // END OF TEST
  // ==========================================================================
  function automatic bit idle();
    return reads.size() == 0 && writes.size() == 0 && responses.size() == 0 && !read_busy
        && snoop_state == SNOOP_IDLE;
  endfunction

  final begin
    $display("L2 reads pending %0d, writes pending %0d, RACK owed %0d, WACK owed %0d, errors %0d",
             reads.size(), writes.size(), rack_owed, wack_owed, errors);
    $display("L2 reads %0d, mean cycles from AR to first R beat %0d", read_count,
             (read_count == 0) ? 0 : read_wait / read_count);
  end

endmodule

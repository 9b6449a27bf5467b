// L2 and memory model for the data cache testbench: AXI4 with ACE responses.
module tb_dcu_l2
  import enc_pkg::*;
  import enc_dcu_pkg::*;
#(
  parameter int unsigned LATENCY = 20
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       axi_awvalid_i,
  output logic                       axi_awready_o,
  input  logic [AXI_ID_W-1:0]        axi_awid_i,
  input  logic [AXI_ADDR_W-1:0]      axi_awaddr_i,
  input  logic [7:0]                 axi_awlen_i,
  input  logic [2:0]                 axi_awsize_i,
  input  logic [2:0]                 axi_awsnoop_i,
  input  logic                       axi_wvalid_i,
  output logic                       axi_wready_o,
  input  logic [AXI_DATA_W-1:0]      axi_wdata_i,
  input  logic [AXI_STRB_W-1:0]      axi_wstrb_i,
  input  logic                       axi_wlast_i,
  output logic                       axi_bvalid_o,
  input  logic                       axi_bready_i,
  output logic [AXI_ID_W-1:0]        axi_bid_o,
  output logic [1:0]                 axi_bresp_o,
  input  logic                       axi_wack_i,
  input  logic                       axi_arvalid_i,
  output logic                       axi_arready_o,
  input  logic [AXI_ID_W-1:0]        axi_arid_i,
  input  logic [AXI_ADDR_W-1:0]      axi_araddr_i,
  input  logic [7:0]                 axi_arlen_i,
  input  logic [3:0]                 axi_arsnoop_i,
  output logic                       axi_rvalid_o,
  input  logic                       axi_rready_i,
  output logic [AXI_ID_W-1:0]        axi_rid_o,
  output logic [AXI_DATA_W-1:0]      axi_rdata_o,
  output logic [3:0]                 axi_rresp_o,
  output logic                       axi_rlast_o,
  input  logic                       axi_rack_i
);

  // ==========================================================================
  // KNOBS AND STATE
  // ==========================================================================
  int unsigned ready_percent = 70;     // AR, AW, W and R handshake odds
  int unsigned shared_percent = 0;     // ReadNotSharedDirty answered IsShared
  int unsigned dirty_percent = 0;      // ReadUnique answered PassDirty
  int unsigned upgrade_delay = 0;      // extra cycles before a CleanUnique answer
  int unsigned write_delay = 0;        // extra cycles before a B response
  bit          snoop_active = 1'b0;    // a snoop to snoop_line is outstanding
  line_addr_t  snoop_line;
  int unsigned errors = 0;

  logic [LINE_BITS-1:0] memory [line_addr_t];
  logic [AXI_DATA_W-1:0] device [paddr_t];     // I/O space by 16-byte beat
  bit                   error_line [line_addr_t];
  int unsigned          read_count [line_addr_t];
  int unsigned          upgrade_count [line_addr_t];
  int unsigned          unique_count [line_addr_t];

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_addr_t          line;
    logic [3:0]          snoop;
    paddr_t              addr;
    longint unsigned     due;
  } read_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_addr_t          line;
    logic [LINE_BITS-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    paddr_t              addr;
    int unsigned         beats;
    longint unsigned     due;
    bit                  complete;
  } write_t;

  read_t           reads[$];
  write_t          writes[$];
  longint unsigned cycle;

  // Current R burst
  bit              r_busy;
  read_t           r_cur;
  int unsigned     r_beat;
  int unsigned     r_beats;
  logic [3:0]      r_resp;
  bit              rack_due;
  int unsigned     wack_due;
  line_addr_t      rack_line;
  line_addr_t      wack_line;

  function automatic logic [LINE_BITS-1:0] pattern(line_addr_t line);
    logic [LINE_BITS-1:0] value;
    for (int i = 0; i < LINE_BITS / 32; i++) begin
      value[i*32 +: 32] = {line[25:0], 6'(i)} ^ 32'h5a5a_0000;
    end
    return value;
  endfunction

  function automatic logic [LINE_BITS-1:0] line_value(line_addr_t line);
    if (!memory.exists(line)) begin
      memory[line] = pattern(line);
    end
    return memory[line];
  endfunction

  // The L2 sends no snoop to a line while its R burst runs or its RACK or
  // WACK is due
  function automatic bit snoop_allowed(line_addr_t line);
    return !(r_busy && r_cur.line == line) && !(rack_due && rack_line == line)
           && !(wack_due != 0 && wack_line == line);
  endfunction

  function automatic bit write_pending(line_addr_t line);
    foreach (writes[i]) begin
      if (writes[i].line == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // CHANNEL MODEL
  // ==========================================================================
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads.delete();
      writes.delete();
      r_busy        <= 1'b0;
      rack_due      <= 1'b0;
      wack_due      <= 0;
      cycle         <= 0;
      axi_arready_o <= 1'b0;
      axi_awready_o <= 1'b0;
      axi_wready_o  <= 1'b0;
      axi_rvalid_o  <= 1'b0;
      axi_rid_o     <= '0;
      axi_rdata_o   <= '0;
      axi_rresp_o   <= '0;
      axi_rlast_o   <= 1'b0;
      axi_bvalid_o  <= 1'b0;
      axi_bid_o     <= '0;
      axi_bresp_o   <= '0;
    end else begin
      cycle <= cycle + 1;

      // Acknowledges
      if (rack_due && !axi_rack_i) begin
        $error("L2: RACK missing after the last read beat");
        errors++;
      end
      rack_due <= axi_rvalid_o && axi_rready_i && axi_rlast_o;
      if (axi_rvalid_o && axi_rready_i && axi_rlast_o) begin
        rack_line <= r_cur.line;
      end
      if (wack_due != 0 && !axi_wack_i) begin
        $error("L2: WACK missing after the write response");
        errors++;
      end
      wack_due <= (axi_bvalid_o && axi_bready_i) ? 1 : 0;

      // AR
      if (axi_arvalid_i && axi_arready_o) begin
        read_t request;
        request.id    = axi_arid_i;
        request.line  = axi_araddr_i[PADDR_W-1:LINE_OFF_W];
        request.snoop = axi_arsnoop_i;
        request.addr  = axi_araddr_i;
        request.due   = cycle + LATENCY;
        if (axi_arsnoop_i == ARSNOOP_CLEAN_UNIQUE) begin
          request.due += upgrade_delay;
          upgrade_count[request.line]++;
        end
        if (axi_arsnoop_i == ARSNOOP_READ_UNIQUE) begin
          unique_count[request.line]++;
        end
        read_count[request.line]++;
        if (write_pending(request.line)) begin
          $error("L2: read of line %h overtook its write-back", request.line);
          errors++;
        end
        if (axi_arid_i == AXI_ID_IO) begin
          if (axi_arlen_i != 0 || axi_arsnoop_i != ARSNOOP_READ_NO_SNOOP) begin
            $error("L2: I/O read is not one ReadNoSnoop beat");
            errors++;
          end
        end else if (axi_araddr_i[LINE_OFF_W-1:0] != '0 || axi_arlen_i != LEN_LINE) begin
          $error("L2: read is not one aligned line");
          errors++;
        end
        reads.push_back(request);
      end
      axi_arready_o <= ($urandom_range(99) < ready_percent);

      // AW and W
      if (axi_awvalid_i && axi_awready_o) begin
        write_t request;
        request.id       = axi_awid_i;
        request.line     = axi_awaddr_i[PADDR_W-1:LINE_OFF_W];
        request.addr     = axi_awaddr_i;
        request.strb     = '0;
        request.data     = '0;
        request.beats    = 0;
        request.due      = 0;
        request.complete = 1'b0;
        if (axi_awid_i == AXI_ID_IO) begin
          if (axi_awsnoop_i != AWSNOOP_WRITE_NO_SNOOP || axi_awlen_i != 0) begin
            $error("L2: I/O write is not one WriteNoSnoop beat");
            errors++;
          end
        end else if (axi_awsnoop_i != AWSNOOP_WRITE_BACK || axi_awlen_i != LEN_LINE) begin
          $error("L2: write is not a WriteBack of one line");
          errors++;
        end
        writes.push_back(request);
      end
      axi_awready_o <= ($urandom_range(99) < ready_percent);

      if (axi_wvalid_i && axi_wready_o) begin
        int target;
        target = -1;
        foreach (writes[i]) begin
          if (target < 0 && !writes[i].complete) begin
            target = i;
          end
        end
        if (target < 0) begin
          $error("L2: W beat without a write address");
          errors++;
        end else begin
          writes[target].data[writes[target].beats*AXI_DATA_W +: AXI_DATA_W] = axi_wdata_i;
          writes[target].strb = axi_wstrb_i;
          writes[target].beats++;
          if (axi_wlast_i) begin
            if (writes[target].beats != ((writes[target].id == AXI_ID_IO) ? 1 : LINE_BEATS)) begin
              $error("L2: write-back with %0d beats", writes[target].beats);
              errors++;
            end
            writes[target].complete = 1'b1;
            writes[target].due      = cycle + LATENCY + write_delay;
          end
        end
      end
      // W is taken only behind its write address
      begin
        bit open;
        open = 1'b0;
        foreach (writes[i]) begin
          open |= !writes[i].complete;
        end
        axi_wready_o <= open && ($urandom_range(99) < ready_percent)
                        && !(axi_wvalid_i && axi_wready_o && axi_wlast_i);
      end

      // B
      if (axi_bvalid_o && axi_bready_i) begin
        axi_bvalid_o <= 1'b0;
      end else if (!axi_bvalid_o) begin
        foreach (writes[i]) begin
          if (!axi_bvalid_o && writes[i].complete && writes[i].due <= cycle) begin
            axi_bvalid_o <= 1'b1;
            axi_bid_o    <= writes[i].id;
            wack_line    <= writes[i].line;
            if (error_line.exists(writes[i].line)) begin
              axi_bresp_o <= 2'b11;
            end else if (writes[i].id == AXI_ID_IO) begin
              paddr_t key;
              key = {writes[i].addr[PADDR_W-1:4], 4'b0000};
              axi_bresp_o <= 2'b00;
              if (!device.exists(key)) begin
                device[key] = '0;
              end
              for (int b = 0; b < AXI_STRB_W; b++) begin
                if (writes[i].strb[b]) begin
                  device[key][b*8 +: 8] = writes[i].data[b*8 +: 8];
                end
              end
            end else begin
              axi_bresp_o <= 2'b00;
              memory[writes[i].line] = writes[i].data;
            end
            writes.delete(i);
            break;
          end
        end
      end

      // R
      if (axi_rvalid_o && axi_rready_i) begin
        axi_rvalid_o <= 1'b0;
        if (axi_rlast_o) begin
          r_busy <= 1'b0;
        end else begin
          r_beat <= r_beat + 1;
        end
      end else if (r_busy && !axi_rvalid_o) begin
        if ($urandom_range(99) < ready_percent) begin
          logic [LINE_BITS-1:0] value;
          value = line_value(r_cur.line);
          axi_rvalid_o <= 1'b1;
          axi_rid_o    <= r_cur.id;
          if (r_cur.id == AXI_ID_IO) begin
            paddr_t key;
            key = {r_cur.addr[PADDR_W-1:4], 4'b0000};
            axi_rdata_o <= device.exists(key) ? device[key] : '0;
          end else begin
            axi_rdata_o <= value[r_beat*AXI_DATA_W +: AXI_DATA_W];
          end
          axi_rresp_o  <= r_resp;
          axi_rlast_o  <= (r_beat == r_beats - 1);
        end
      end else if (!r_busy) begin
        foreach (reads[i]) begin
          if (!r_busy && reads[i].due <= cycle
              && !(snoop_active && reads[i].line == snoop_line)) begin
            r_cur   <= reads[i];
            r_busy  <= 1'b1;
            r_beat  <= 0;
            r_beats <= (reads[i].snoop == ARSNOOP_CLEAN_UNIQUE || reads[i].id == AXI_ID_IO)
                       ? 1 : LINE_BEATS;
            if (error_line.exists(reads[i].line)) begin
              r_resp <= 4'b0011;
            end else if (reads[i].id == AXI_ID_IO) begin
              r_resp <= 4'b0000;
            end else if (reads[i].snoop == ARSNOOP_READ_NSD) begin
              r_resp <= {($urandom_range(99) < shared_percent), 3'b000};
            end else if (reads[i].snoop == ARSNOOP_READ_UNIQUE) begin
              r_resp <= {1'b0, ($urandom_range(99) < dirty_percent), 2'b00};
            end else begin
              r_resp <= 4'b0000;
            end
            reads.delete(i);
            break;
          end
        end
      end
    end
  end

endmodule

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

  // Race agent: a kick from the testbench, the final check and its result
  // (0 off, 1 running, 2 passed, 3 failed)
  input  logic                  race_kick_i,
  input  logic                  race_final_i,
  output int unsigned           race_result_o,

  // Status
  output int unsigned           outstanding_o,
  output int unsigned           errors_o
);

  localparam logic [1:0] RESP_OKAY   = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [1:0] BURST_WRAP  = 2'b10;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;

  // ACE snoop and request codes
  localparam logic [3:0] AC_READ_ONCE      = 4'b0000;
  localparam logic [3:0] AC_READ_SHARED    = 4'b0001;
  localparam logic [3:0] AC_READ_CLEAN     = 4'b0010;
  localparam logic [3:0] AC_READ_NOT_SHARED_DIRTY = 4'b0011;
  localparam logic [3:0] AC_READ_UNIQUE    = 4'b0111;
  localparam logic [3:0] AC_CLEAN_SHARED   = 4'b1000;
  localparam logic [3:0] AC_CLEAN_INVALID  = 4'b1001;
  localparam logic [3:0] AC_MAKE_INVALID   = 4'b1101;
  localparam logic [3:0] AR_CLEAN_UNIQUE   = 4'b1011;
  localparam logic [2:0] AW_WRITE_BACK     = 3'b011;
  localparam logic [15:0] SNOOP_ALL    = 16'h238f;  // the eight snoop types
  localparam logic [15:0] SNOOP_LEGACY = 16'h0306;  // ReadShared, ReadClean, CleanShared and
                                                    // CleanInvalid

  // What the L2 has granted the core for a line: an upper bound, because
  // the core drops clean lines without telling
  typedef enum logic [1:0] {
    HELD_NONE,
    HELD_SHARED,
    HELD_UNIQUE
  } held_e;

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
  bit              coherent;          // snoop held lines and check every answer
  int unsigned     snoop_bound;       // cycles from AC valid to the CR handshake
  int unsigned     grant_percent;     // chance of a fill granted shared or dirty
  logic [15:0]     snoop_kinds;       // snoop types drawn, one bit per ACSNOOP code
  int unsigned     writeback_percent; // chance of snooping a WriteBack's line before its AW
  int unsigned     invalidate_percent; // chance of an invalidating snoop ahead of that ReadOnce
  bit              race;              // increment the race word after taking its line
  int unsigned     race_count;        // increments of the agent at most
  int unsigned     race_snoop_period; // constant snoops to the race line, 0 for none
  logic [15:0]     race_kinds;        // snoop types of those, one bit per ACSNOOP code
  bit              coherence_log;     // print every grant, WriteBack and snoop answer
  longint unsigned read_delay [longint unsigned];   // read latency by line
  longint unsigned unique_error [longint unsigned]; // SLVERR delay of ownership reads by line

  // Bus order checks, each leaving out the first few requests it judges. A
  // read of during_line must be accepted while each read of during_open_line
  // is outstanding. A read of before_line must be accepted ahead of each
  // request to before_mark_line, after the one before and after the last
  // request to before_start_line.
  bit              during_on;
  longint unsigned during_line;
  longint unsigned during_open_line;
  int unsigned     during_exempt;
  bit              before_on;
  longint unsigned before_line;
  longint unsigned before_mark_line;
  int unsigned     before_exempt;
  bit              before_start_on;
  longint unsigned before_start_line;
  bit              during_start_on;
  longint unsigned during_start_line;
  int unsigned     during_outstanding; // reads of during_open_line accepted, last beat not sent
  bit              during_seen;
  int unsigned     during_judged;
  int unsigned     during_passed;
  bit              before_seen;
  int unsigned     before_judged;
  int unsigned     before_passed;

  initial begin
    if (!$value$plusargs("L2_READY_PCT=%d", ready_percent)) begin
      ready_percent = 70;
    end
    if (!$value$plusargs("L2_VALID_PCT=%d", valid_percent)) begin
      valid_percent = 80;
    end
    coherent = $test$plusargs("L2_COHERENT");
    if (!$value$plusargs("L2_SNOOP=%d", snoop_period)) begin
      snoop_period = coherent ? 40 : 0;
    end
    snoop_after_reset = $test$plusargs("L2_SNOOP_AFTER_RESET");
    if (!$value$plusargs("L2_SNOOP_BASE=%h", snoop_base)) begin
      snoop_base = 64'h8000_0000;
    end
    if (!$value$plusargs("L2_SNOOP_SPAN=%h", snoop_span)) begin
      snoop_span = 64'h1_0000;
    end
    if (!$value$plusargs("L2_SNOOP_BOUND=%d", snoop_bound)) begin
      snoop_bound = 512;
    end
    if (!$value$plusargs("L2_GRANT_PCT=%d", grant_percent)) begin
      grant_percent = coherent ? 30 : 0;
    end
    if (!$value$plusargs("L2_SNOOP_KINDS=%h", snoop_kinds)) begin
      snoop_kinds = coherent ? SNOOP_ALL : SNOOP_LEGACY;
    end
    if (!$value$plusargs("L2_SNOOP_WRITEBACK=%d", writeback_percent)) begin
      writeback_percent = coherent ? 20 : 0;
    end
    if (!$value$plusargs("L2_WRITEBACK_INVALIDATE=%d", invalidate_percent)) begin
      invalidate_percent = 50;
    end
    race = $test$plusargs("L2_RACE_AGENT");
    coherence_log = $test$plusargs("L2_LOG");
    if (!$value$plusargs("L2_RACE_COUNT=%d", race_count)) begin
      race_count = 16;
    end
    if (!$value$plusargs("L2_RACE_SNOOP=%d", race_snoop_period)) begin
      race_snoop_period = 0;
    end
    if (!$value$plusargs("L2_RACE_KINDS=%h", race_kinds)) begin
      race_kinds = SNOOP_ALL & ~(16'd1 << AC_MAKE_INVALID);
    end

    during_judged = 0;
    during_passed = 0;
    before_judged = 0;
    before_passed = 0;
    parse_line_table("L2_READ_DELAY", read_delay);
    parse_line_table("L2_UNIQUE_SLVERR", unique_error);
    during_on = parse_order("L2_READ_DURING", during_line, during_open_line, during_exempt,
                            during_start_on, during_start_line);
    before_on = parse_order("L2_READ_BEFORE", before_line, before_mark_line, before_exempt,
                            before_start_on, before_start_line);
    if (during_start_on) begin
      $fatal(1, "L2: +L2_READ_DURING takes no fourth line");
    end

    // Error ranges lie outside the reference simulator's memory map
    if ($test$plusargs("L2_ERRORS")) begin
      error_ranges.push_back('{64'h2000_0000, 64'h2fff_ffff, RESP_DECERR});
      error_ranges.push_back('{64'h9000_0000, 64'h9fff_ffff, RESP_SLVERR});
    end
  end

  // Fields of a comma-separated plusarg value
  function automatic void split(string text, ref string items [$]);
    string item = "";
    items.delete();
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] != ",") begin
        item = {item, string'(text[i])};
      end else begin
        items.push_back(item);
        item = "";
      end
    end
    items.push_back(item);
  endfunction

  // A list of LINE@CYCLES, the line in hex
  function automatic void parse_line_table(string name,
                                           ref longint unsigned cycles_of [longint unsigned]);
    string           text;
    string           items [$];
    longint unsigned line;
    longint unsigned cycles;
    if (!$value$plusargs({name, "=%s"}, text)) begin
      return;
    end
    split(text, items);
    foreach (items[i]) begin
      if ($sscanf(items[i], "%h@%d", line, cycles) != 2) begin
        $fatal(1, "L2: cannot read %s entry %s, expected LINE@CYCLES", name, items[i]);
      end
      cycles_of[line_of(line)] = cycles;
    end
  endfunction

  // FIRST,SECOND[,COUNT[,START]], the lines in hex
  function automatic bit parse_order(string name, output longint unsigned first,
                                     output longint unsigned second, output int unsigned count,
                                     output bit start_on, output longint unsigned start);
    string text;
    string items [$];
    first    = 0;
    second   = 0;
    count    = 0;
    start_on = 1'b0;
    start    = 0;
    if (!$value$plusargs({name, "=%s"}, text)) begin
      return 1'b0;
    end
    split(text, items);
    if (items.size() < 2 || items.size() > 4 || $sscanf(items[0], "%h", first) != 1
        || $sscanf(items[1], "%h", second) != 1
        || (items.size() > 2 && $sscanf(items[2], "%d", count) != 1)
        || (items.size() > 3 && $sscanf(items[3], "%h", start) != 1)) begin
      $fatal(1, "L2: cannot read %s=%s, expected FIRST,SECOND[,COUNT[,START]]", name, text);
    end
    first    = line_of(first);
    second   = line_of(second);
    start    = line_of(start);
    start_on = items.size() > 3;
    return 1'b1;
  endfunction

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
    logic [3:0]          snoop;      // ARSNOOP, or AWSNOOP with a zero on top
    logic [1:0]          grant;      // {IsShared, PassDirty} of a read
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

  typedef enum logic [1:0] {
    SNOOP_IDLE,
    SNOOP_ADDRESS,
    SNOOP_RESPONSE,
    SNOOP_DATA
  } snoop_state_e;

  snoop_state_e    snoop_state;
  longint unsigned snoop_line;
  bit              writeback_hold;    // AW held while its line is snooped
  bit              writeback_snooped; // the waiting AW had its snoops

  // Set at once by the block that starts a snoop or a read burst, so the
  // other block sees it in the same cycle whichever runs first
  bit              snoop_open;
  bit              read_open;

  // Race agent on the word at enc_race_word
  longint unsigned race_word;
  longint unsigned race_line;
  longint unsigned race_expected;     // initial value plus the program's increments
  bit              race_armed;
  longint unsigned race_due;
  longint unsigned race_next_snoop;
  bit              race_in_snoop;
  int unsigned     race_done;
  int unsigned     race_result;
  longint unsigned race_worst;        // slowest answer to an agent snoop

  assign race_result_o = race_result;

  // Coherence bookkeeping
  held_e           held [longint unsigned];          // by line address
  longint unsigned rack_lines [$];                   // reads whose RACK is owed
  burst_t          wack_writes [$];                  // writes whose WACK is owed
  int unsigned     writeback_open [longint unsigned]; // WriteBacks from AW to WACK
  longint unsigned writebacks_dropped;
  longint unsigned writebacks_stored;
  longint unsigned grants [3];

  function automatic longint unsigned line_of(longint unsigned address);
    return address & ~longint'(LINE_BYTES - 1);
  endfunction

  function automatic held_e held_state(longint unsigned line);
    return held.exists(line) ? held[line] : HELD_NONE;
  endfunction

  assign outstanding_o = reads.size() + writes.size() + responses.size()
                       + (read_busy ? 1 : 0) + rack_owed + wack_owed;
  assign errors_o      = errors;

  function automatic void complain(string text);
    errors++;
    $display("L2 ERROR cycle %0d: %s", cycle, text);
  endfunction

  // Oldest due transaction of a random ID among those whose first entry is
  // due. A read of the line under snoop waits, as the L2 ordered the snoop first.
  function automatic int pick(const ref burst_t queue [$], input bit is_read);
    int          candidates [$];
    bit [15:0]   seen;
    seen = '0;
    foreach (queue[i]) begin
      if (!seen[queue[i].id]) begin
        seen[queue[i].id] = 1'b1;
        if (queue[i].due <= cycle
            && !(is_read && snoop_open && line_of(queue[i].addr) == snoop_line)) begin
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

  // Writes a burst once AW and all of its beats have arrived. A WriteBack
  // to the line under snoop waits for the answer, and it is stored only
  // while the core is still recorded as the line's unique holder.
  function automatic void retire_writes();
    while (writes.size() != 0 && wbeats.size() >= writes[0].length + 1) begin
      burst_t request;
      bit     store;
      if (writes[0].snoop[2:0] == AW_WRITE_BACK && snoop_open
          && line_of(writes[0].addr) == snoop_line) begin
        break;
      end
      request = writes.pop_front();
      store   = 1'b1;
      if (request.snoop[2:0] == AW_WRITE_BACK) begin
        store = held_state(line_of(request.addr)) == HELD_UNIQUE;
        if (coherence_log) begin
          $display("L2 cycle %0d: WriteBack of line %h id %0d %s", cycle, line_of(request.addr),
                   request.id, store ? "stored" : "dropped");
        end
        held[line_of(request.addr)] = HELD_NONE;
        if (store) begin
          writebacks_stored++;
        end else begin
          writebacks_dropped++;
        end
      end
      for (int unsigned beat = 0; beat <= request.length; beat++) begin
        wbeat_t          w = wbeats.pop_front();
        longint unsigned address = beat_address(request.addr, beat, request.length,
                                                request.burst);
        if (w.last != (beat == request.length)) begin
          complain($sformatf("WLAST %0b on beat %0d of a %0d-beat write to %h", w.last, beat,
                             request.length + 1, request.addr));
        end
        if (request.resp == RESP_OKAY && store) begin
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

  // Response bits of a read, {IsShared, PassDirty}. A ReadNotSharedDirty may
  // be granted shared or dirty, a ReadUnique dirty, never both together.
  function automatic logic [1:0] grant(logic [3:0] snoop);
    int unsigned draw = $urandom % 100;
    if (snoop == AC_READ_NOT_SHARED_DIRTY && draw < grant_percent) begin
      return (draw < grant_percent / 2) ? 2'b10 : 2'b01;
    end
    if (snoop == AC_READ_UNIQUE && draw < grant_percent / 2) begin
      return 2'b01;
    end
    return 2'b00;
  endfunction

  function automatic longint unsigned read_latency(longint unsigned address);
    return read_delay.exists(line_of(address)) ? read_delay[line_of(address)]
                                               : longint'(LATENCY);
  endfunction

  // Order checks at each accepted request and each last read beat
  function automatic void order_read(longint unsigned line);
    if (during_on && line == during_line && during_outstanding != 0) begin
      during_seen = 1'b1;
    end
    if (during_on && line == during_open_line) begin
      if (during_outstanding == 0) begin
        during_seen = 1'b0;
      end
      during_outstanding++;
    end
    if (before_on && line == before_line) begin
      before_seen = 1'b1;
    end
    order_mark(line);
  endfunction

  function automatic void order_mark(longint unsigned line);
    if (before_start_on && line == before_start_line) begin
      before_seen = 1'b0;
    end
    if (!before_on || line != before_mark_line) begin
      return;
    end
    before_judged++;
    if (before_judged > before_exempt) begin
      if (before_seen) begin
        before_passed++;
      end else begin
        complain($sformatf("request %0d to line %h without a read of line %h ahead of it",
                           before_judged, before_mark_line, before_line));
      end
    end
    before_seen = 1'b0;
  endfunction

  function automatic void order_read_done(longint unsigned line);
    if (!during_on || line != during_open_line || during_outstanding == 0) begin
      return;
    end
    during_outstanding--;
    if (during_outstanding != 0) begin
      return;
    end
    during_judged++;
    if (during_judged > during_exempt) begin
      if (during_seen) begin
        during_passed++;
      end else begin
        complain($sformatf("read %0d of line %h ended with no read of line %h while open",
                           during_judged, during_open_line, during_line));
      end
    end
  endfunction

  function automatic void install(burst_t read);
    longint unsigned line = line_of(read.addr);
    if (coherence_log) begin
      $display("L2 cycle %0d: read %b of line %h id %0d answered with IsShared %0b PassDirty %0b",
               cycle, read.snoop, line, read.id, read.grant[1], read.grant[0]);
    end
    unique case (read.snoop)
      AC_READ_NOT_SHARED_DIRTY: begin
        held[line] = read.grant[1] ? HELD_SHARED : HELD_UNIQUE;
        grants[read.grant[1] ? 1 : (read.grant[0] ? 2 : 0)]++;
      end
      AC_READ_UNIQUE, AR_CLEAN_UNIQUE: begin
        held[line] = HELD_UNIQUE;
      end
      default: begin
      end
    endcase
    if (race && line == race_line && held_state(line) == HELD_UNIQUE && !race_armed) begin
      race_armed = 1'b1;
      race_due   = cycle + longint'($urandom_range(0, 40));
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
      held.delete();
      read_open = 1'b0;
      rack_lines.delete();
      wack_writes.delete();
      writeback_open.delete();
      during_outstanding = 0;
      during_seen   = 1'b0;
      before_seen   = 1'b0;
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
        request.snoop  = {1'b0, axi_awsnoop_i};
        request.grant  = '0;
        if (axi_awsnoop_i == AW_WRITE_BACK) begin
          writeback_open[line_of(request.addr)]++;
        end
        writes.push_back(request);
      end
      if (axi_arvalid_i && axi_arready_o) begin
        order_read(line_of(longint'(axi_araddr_i)));
      end
      if (axi_awvalid_i && axi_awready_o) begin
        order_mark(line_of(longint'(axi_awaddr_i)));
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
        request.due      = cycle + read_latency(request.addr);
        request.accepted = cycle;
        request.snoop    = axi_arsnoop_i;
        request.grant    = '0;
        if (unique_error.exists(line_of(request.addr))
            && axi_arsnoop_i inside {AC_READ_UNIQUE, AR_CLEAN_UNIQUE}) begin
          request.resp = RESP_SLVERR;
          request.due  = cycle + unique_error[line_of(request.addr)];
        end
        reads.push_back(request);
      end
      // A WriteBack waiting on AW: hold it and snoop its line first, with
      // ReadOnce, or with an invalidating snoop and then ReadOnce. The hold
      // is decided here, with AWREADY, so the AW cannot slip in meanwhile.
      if (axi_awvalid_i && axi_awready_o) begin
        writeback_snooped = 1'b0;
      end
      if (coherent && !writeback_hold && !writeback_snooped && axi_awvalid_i && !axi_awready_o
          && axi_awsnoop_i == AW_WRITE_BACK && snoopable(line_of(longint'(axi_awaddr_i)))
          && chance(writeback_percent)) begin
        writeback_hold    = 1'b1;
        writeback_snooped = 1'b1;
        writeback_line    = line_of(longint'(axi_awaddr_i));
        if (chance(invalidate_percent)) begin
          writeback_kinds.push_back(chance(50) ? AC_CLEAN_INVALID : AC_READ_UNIQUE);
        end
        writeback_kinds.push_back(AC_READ_ONCE);
      end
      axi_awready_o <= chance(ready_percent) && !writeback_hold;
      axi_wready_o  <= chance(ready_percent);
      axi_arready_o <= chance(ready_percent);

      // Write responses
      if (axi_bvalid_o && axi_bready_i) begin
        axi_bvalid_o <= 1'b0;
      end else if (!axi_bvalid_o && chance(valid_percent)) begin
        automatic int index = pick(responses, 1'b0);
        if (index >= 0) begin
          axi_bvalid_o <= 1'b1;
          axi_bid_o    <= responses[index].id;
          axi_bresp_o  <= responses[index].resp;
          wack_writes.push_back(responses[index]);
          responses.delete(index);
        end
      end

      // Read data, one burst at a time
      if (axi_rvalid_o && axi_rready_i) begin
        axi_rvalid_o <= 1'b0;
        if (axi_rlast_o) begin
          read_busy <= 1'b0;
          read_open = 1'b0;
          order_read_done(line_of(read_active.addr));
          rack_lines.push_back(line_of(read_active.addr));
          if (read_active.resp == RESP_OKAY) begin
            install(read_active);
          end else if (coherence_log) begin
            $display("L2 cycle %0d: read %b of line %h id %0d taken at cycle %0d answered with %b",
                     cycle, read_active.snoop, line_of(read_active.addr), read_active.id,
                     read_active.accepted, read_active.resp);
          end
        end else begin
          read_beat <= read_beat + 1;
        end
      end else if (!axi_rvalid_o && chance(valid_percent)) begin
        automatic int unsigned beat = read_beat;
        automatic bit          present = read_busy;
        if (!read_busy) begin
          automatic int index = pick(reads, 1'b1);
          if (index >= 0) begin
            read_active = reads[index];
            read_active.grant = grant(read_active.snoop);
            read_open = 1'b1;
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
          axi_rresp_o  <= {read_active.grant, read_active.resp};
          // CleanUnique is dataless, so ACE answers it with one transfer
          axi_rlast_o  <= beat == read_active.length || read_active.snoop == AR_CLEAN_UNIQUE;
        end
      end

      // ACE acknowledgements, each at least a cycle after its handshake
      if (axi_rack_i && rack_owed == 0) begin
        complain("RACK with no read to acknowledge");
      end
      if (axi_wack_i && wack_owed == 0) begin
        complain("WACK with no write response to acknowledge");
      end
      if (axi_rack_i && rack_lines.size() != 0) begin
        void'(rack_lines.pop_front());
      end
      if (axi_wack_i && wack_writes.size() != 0) begin
        automatic burst_t done = wack_writes.pop_front();
        if (done.snoop[2:0] == AW_WRITE_BACK && writeback_open[line_of(done.addr)] != 0) begin
          writeback_open[line_of(done.addr)]--;
        end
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
  // The L2 acts for a second coherent agent. It snoops lines it has granted
  // the core, with every snoop type, and checks each answer against what it
  // granted. Data only moves, so the program sees no change. MakeInvalid
  // drops dirty data, so it is sent only to lines the core holds clean.
  int unsigned     snoop_timer;
  int unsigned     snoop_beat;
  bit              snoop_dirty;
  bit              snoop_clean_data;
  bit              first_cycle;
  logic [3:0]      snoop_kind;
  held_e           snoop_held;
  longint unsigned snoop_sent;
  bit              snoop_late;
  logic [3:0]      writeback_kinds [$];
  longint unsigned writeback_line;
  longint unsigned snoop_count [16];
  longint unsigned snoop_data;
  longint unsigned snoop_passdirty;
  longint unsigned snoop_worst;

  function automatic bit snoopable(longint unsigned line);
    foreach (rack_lines[i]) begin
      if (rack_lines[i] == line) begin
        return 1'b0;
      end
    end
    if (writeback_open.exists(line) && writeback_open[line] != 0) begin
      return 1'b0;
    end
    if (axi_awvalid_i && axi_awready_o && axi_awsnoop_i == AW_WRITE_BACK
        && line_of(longint'(axi_awaddr_i)) == line) begin
      return 1'b0;
    end
    return !(read_open && line_of(read_active.addr) == line);
  endfunction

  function automatic bit choose_line(output longint unsigned line);
    longint unsigned candidates [$];
    if (coherent && chance(80)) begin
      foreach (held[address]) begin
        if (held[address] != HELD_NONE && address >= snoop_base
            && address < snoop_base + snoop_span && snoopable(address)) begin
          candidates.push_back(address);
        end
      end
    end
    if (candidates.size() != 0) begin
      line = candidates[$urandom % candidates.size()];
      return 1'b1;
    end
    line = line_of(snoop_base + longint'($urandom) % snoop_span);
    return snoopable(line);
  endfunction

  function automatic logic [3:0] draw_kind(logic [15:0] mask, longint unsigned line);
    logic [3:0] kinds [$];
    logic [3:0] kind;
    for (int k = 0; k < 16; k++) begin
      if (mask[k]) begin
        kinds.push_back(4'(k));
      end
    end
    kind = kinds[$urandom % kinds.size()];
    if (kind == AC_MAKE_INVALID && held_state(line) == HELD_UNIQUE) begin
      kind = AC_CLEAN_INVALID;
    end
    return kind;
  endfunction

  function automatic bit invalidating(logic [3:0] kind);
    return kind == AC_READ_UNIQUE || kind == AC_CLEAN_INVALID || kind == AC_MAKE_INVALID;
  endfunction

  // CRRESP is {WasUnique, IsShared, PassDirty, Error, DataTransfer}
  function automatic void check_answer(logic [4:0] answer);
    string where = $sformatf("snoop %b to line %h (granted %s)", snoop_kind, snoop_line,
                             snoop_held.name());
    if (coherence_log) begin
      $display("L2 cycle %0d: %s answered %b", cycle, where, answer);
    end
    if (answer[1]) begin
      complain({where, ": Error set"});
    end
    if (answer[2] && !answer[0]) begin
      complain({where, ": PassDirty without DataTransfer"});
    end
    if (answer[2] && snoop_held != HELD_UNIQUE) begin
      complain({where, ": PassDirty for a line not granted unique"});
    end
    if (answer[4] && snoop_held != HELD_UNIQUE) begin
      complain({where, ": WasUnique for a line not granted unique"});
    end
    if (snoop_held == HELD_NONE && (answer[0] || answer[3])) begin
      complain({where, ": data or IsShared for a line the core does not hold"});
    end
    if (invalidating(snoop_kind) && answer[3]) begin
      complain({where, ": IsShared after an invalidating snoop"});
    end
    if (snoop_kind == AC_MAKE_INVALID && answer[2]) begin
      complain({where, ": PassDirty on MakeInvalid"});
    end

    // A line that stays dirty in the core may send newer data without
    // PassDirty only on ReadOnce; any other clean answer matches memory.
    snoop_clean_data = answer[0] && !answer[2]
                    && !(snoop_kind == AC_READ_ONCE && snoop_held == HELD_UNIQUE);
    // A line answered from the eviction buffer still carries the only dirty
    // copy after ReadOnce, so a ReadOnce answered with data keeps IsShared
    if (snoop_kind == AC_READ_ONCE && answer[0] && !answer[3]) begin
      complain({where, ": ReadOnce answered with data but without IsShared"});
    end

    // ReadOnce and CleanShared leave a unique holder unique, whatever
    // IsShared says. After any other snoop IsShared clear means the core
    // keeps no copy, so its later WriteBack of the line is dropped.
    if (invalidating(snoop_kind)) begin
      held[snoop_line] = HELD_NONE;
    end else if (snoop_kind != AC_READ_ONCE && snoop_kind != AC_CLEAN_SHARED) begin
      held[snoop_line] = !answer[3] ? HELD_NONE
                       : (snoop_held == HELD_UNIQUE) ? HELD_SHARED : snoop_held;
    end
  endfunction

  // The agent's own write follows its snoop, so the word in memory then
  // holds every increment made so far
  function automatic void snoop_finished();
    if (!race_in_snoop) begin
      return;
    end
    race_in_snoop = 1'b0;
    if (cycle - snoop_sent > race_worst) begin
      race_worst = cycle - snoop_sent;
    end
    if (race_final_i) begin
      race_expected += longint'(race_done);
      if (enc_tb_pkg::mem_read_dword(race_word) == race_expected) begin
        race_result = 2;
      end else begin
        race_result = 3;
        complain($sformatf("race word %h holds %h, expected %h with %0d increments of the agent",
                           race_word, enc_tb_pkg::mem_read_dword(race_word), race_expected,
                           race_done));
      end
    end else begin
      enc_tb_pkg::mem_write_dword(race_word, enc_tb_pkg::mem_read_dword(race_word) + 1);
      race_done++;
    end
  endfunction

  // Program symbols: enc_race_word, and enc_race_count with the number of
  // increments the program makes
  function automatic void race_setup();
    longint unsigned count_address = enc_tb_pkg::symbol("enc_race_count");
    race_word = enc_tb_pkg::symbol("enc_race_word");
    if (race_word == '1 || count_address == '1) begin
      complain("race agent on, but the program has no enc_race_word or enc_race_count");
      race_result = 3;
      return;
    end
    race_line     = line_of(race_word);
    race_expected = enc_tb_pkg::mem_read_dword(race_word)
                  + enc_tb_pkg::mem_read_dword(count_address);
    race_result   = 1;
  endfunction

  // Snoops asked for by a testbench that sees the core only at its ports:
  // CleanShared of one line while the program runs, and CleanInvalid of
  // every line granted unique at the end, so that memory holds the core's
  // last stores
  typedef struct {
    longint unsigned line;
    logic [3:0]      kind;
  } asked_t;

  asked_t asked [$];

  function automatic void ask_clean(longint unsigned address);
    asked.push_back('{line_of(address), AC_CLEAN_SHARED});
  endfunction

  function automatic void ask_flush();
    foreach (held[line]) begin
      if (held[line] == HELD_UNIQUE) begin
        asked.push_back('{line, AC_CLEAN_INVALID});
      end
    end
  endfunction

  function automatic bit asked_done();
    return asked.size() == 0 && !snoop_open;
  endfunction

  task automatic send(longint unsigned line, logic [3:0] kind);
    snoop_line     = line;
    snoop_open     = 1'b1;
    snoop_kind    <= kind;
    snoop_held    <= held_state(line);
    snoop_sent    <= cycle;
    snoop_late    <= 1'b0;
    snoop_timer   <= 0;
    ace_acvalid_o <= 1'b1;
    ace_acaddr_o  <= AXI_ADDR_W'(line);
    ace_acsnoop_o <= kind;
    snoop_state   <= SNOOP_ADDRESS;
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_state    <= SNOOP_IDLE;
      snoop_timer    <= 0;
      snoop_beat     <= 0;
      snoop_dirty    <= 1'b0;
      first_cycle    <= 1'b1;
      snoop_line     = 0;
      snoop_open     = 1'b0;
      writeback_hold = 1'b0;
      writeback_snooped = 1'b0;
      writeback_kinds.delete();
      asked.delete();
      race_armed     = 1'b0;
      race_in_snoop  = 1'b0;
      race_done      = 0;
      race_result    = 0;
      race_next_snoop = 0;
      ace_acvalid_o  <= 1'b0;
      ace_acaddr_o   <= '0;
      ace_acsnoop_o  <= '0;
      ace_acprot_o   <= '0;
      ace_crready_o  <= 1'b0;
      ace_cdready_o  <= 1'b0;
    end else begin
      first_cycle   <= 1'b0;
      ace_crready_o <= chance(ready_percent);
      ace_cdready_o <= chance(ready_percent);
      if ((race || race_snoop_period != 0) && first_cycle) begin
        race_setup();
      end
      if (race && race_kick_i && race_done < race_count) begin
        race_armed = 1'b1;
        race_due   = cycle;
      end

      // Every snoop is answered within the bound
      if (coherent && !snoop_late && snoop_state inside {SNOOP_ADDRESS, SNOOP_RESPONSE}
          && cycle > snoop_sent + longint'(snoop_bound)) begin
        snoop_late <= 1'b1;
        complain($sformatf("snoop %b to line %h sent at cycle %0d not answered within %0d cycles",
                           snoop_kind, snoop_line, snoop_sent, snoop_bound));
      end

      unique case (snoop_state)
        SNOOP_IDLE: begin
          automatic longint unsigned line;
          snoop_timer <= snoop_timer + 1;

          // Snoops for a held WriteBack first, then the race agent, then
          // random snoops
          if (writeback_kinds.size() != 0 && snoopable(writeback_line)) begin
            send(writeback_line, writeback_kinds.pop_front());
          end else if (writeback_hold) begin
            writeback_hold = 1'b0;
            writeback_kinds.delete();
          end else if (asked.size() != 0 && snoopable(asked[0].line)) begin
            automatic asked_t next = asked.pop_front();
            send(next.line, next.kind);
          end else if (race_result == 1 && race_final_i && snoopable(race_line)) begin
            race_in_snoop = 1'b1;
            send(race_line, AC_CLEAN_INVALID);
          end else if (race_result == 1 && race_armed && cycle >= race_due
                       && race_done < race_count && !race_final_i && snoopable(race_line)) begin
            race_armed    = 1'b0;
            race_in_snoop = 1'b1;
            send(race_line, AC_READ_UNIQUE);
          end else if (race_result == 1 && race_snoop_period != 0 && cycle >= race_next_snoop
                       && !race_final_i && snoopable(race_line)) begin
            race_next_snoop = cycle + longint'(race_snoop_period);
            send(race_line, draw_kind(race_kinds, race_line));
          end else if (((snoop_period != 0 && snoop_timer >= snoop_period)
                        || (snoop_after_reset && first_cycle)) && choose_line(line)) begin
            send(line, draw_kind(snoop_kinds, line));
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
            if (!ace_crresp_i[0]) begin
              snoop_open = 1'b0;
              snoop_finished();
            end
            if (cycle - snoop_sent > snoop_worst) begin
              snoop_worst = cycle - snoop_sent;
            end
            snoop_count[snoop_kind]++;
            snoop_data      += longint'(ace_crresp_i[0]);
            snoop_passdirty += longint'(ace_crresp_i[2]);
            if (coherent) begin
              check_answer(ace_crresp_i);
            end else begin
              snoop_clean_data = 1'b0;
              if (ace_crresp_i[2] && !ace_crresp_i[0]) begin
                complain("snoop response PassDirty without DataTransfer");
              end
            end
          end
        end
        SNOOP_DATA: begin
          if (ace_cdvalid_i && ace_cdready_o) begin
            automatic longint unsigned base = snoop_line + longint'(snoop_beat * BEAT_BYTES);
            if (snoop_clean_data && ace_cddata_i !== read_beat_data(base)) begin
              complain($sformatf("snoop %b to line %h: clean data %h on beat %0d, memory holds %h",
                                 snoop_kind, snoop_line, ace_cddata_i, snoop_beat,
                                 read_beat_data(base)));
            end
            if (snoop_dirty) begin
              for (int b = 0; b < BEAT_BYTES; b++) begin
                enc_tb_pkg::mem_write(base + longint'(b), ace_cddata_i[8*b+:8]);
              end
            end
            snoop_beat <= snoop_beat + 1;
            if (ace_cdlast_i != (snoop_beat == LINE_BEATS - 1)) begin
              complain($sformatf("CDLAST %0b on snoop beat %0d", ace_cdlast_i, snoop_beat));
            end
            if (ace_cdlast_i) begin
              snoop_state <= SNOOP_IDLE;
              snoop_open = 1'b0;
              snoop_finished();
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
    if (snoop_period != 0 || coherent) begin
      $display("L2 snoops ReadOnce %0d ReadShared %0d ReadClean %0d ReadNotSharedDirty %0d",
               snoop_count[0], snoop_count[1], snoop_count[2], snoop_count[3]);
      $display("L2 snoops ReadUnique %0d CleanShared %0d CleanInvalid %0d MakeInvalid %0d",
               snoop_count[7], snoop_count[8], snoop_count[9], snoop_count[13]);
      $display("L2 snoop answers with data %0d, PassDirty %0d, slowest %0d cycles",
               snoop_data, snoop_passdirty, snoop_worst);
      $display("L2 fills granted unique %0d, shared %0d, dirty %0d", grants[0], grants[1],
               grants[2]);
      $display("L2 WriteBacks stored %0d, dropped %0d", writebacks_stored, writebacks_dropped);
      if (race) begin
        $display("L2 race agent increments %0d, slowest of its snoops %0d cycles", race_done,
                 race_worst);
      end
    end
    if (during_on) begin
      $display("L2 reads of line %h with a read of line %h while open: %0d of %0d, %0d left out",
               during_open_line, during_line, during_passed,
               (during_judged > during_exempt) ? during_judged - during_exempt : 0,
               (during_judged > during_exempt) ? during_exempt : during_judged);
    end
    if (before_on) begin
      $display("L2 requests to line %h after a read of line %h: %0d of %0d judged, %0d left out",
               before_mark_line, before_line, before_passed,
               (before_judged > before_exempt) ? before_judged - before_exempt : 0,
               (before_judged > before_exempt) ? before_exempt : before_judged);
    end
    $display("L2 reads %0d, mean cycles from AR to first R beat %0d", read_count,
             (read_count == 0) ? 0 : read_wait / read_count);
  end

endmodule

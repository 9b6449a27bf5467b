// Fetch along random FTQ entries against a memory, with misses, faults, redirects, FENCE.I and reset.
module tb_ifu;

  import enc_pkg::*;

  // ==========================================================================
  // SETTINGS
  // ==========================================================================
  localparam int unsigned CYCLES = 40000;
  localparam int unsigned WATCHDOG = CYCLES + 5000;
  localparam int unsigned STALL_LIMIT = 3000;
  localparam int unsigned MEM_BYTES = 65536;
  localparam logic [63:0] MEM_BASE = 64'h8000_0000;
  localparam logic [63:0] BOOT_ADDR = 64'h8000_0100;
  localparam logic [63:0] IO_TARGET = 64'h4000_0120;
  localparam logic [3:0] PMP_PAGE = 4'hE;
  // In this page PMP refuses bytes 8 to 15 of the chunks at offset 0x30
  localparam logic [3:0] GRANULE_PAGE = 4'hD;
  localparam logic [3:0] ERROR_PAGE = 4'hF;
  localparam int unsigned LATENCY_AT = 2500;
  localparam int unsigned RANDOM_AT = 4000;
  localparam int unsigned RESET_AT = 26000;
  localparam int unsigned FENCE_PERIOD = 3500;
  localparam int unsigned CONFLICT_AT = 14000;
  localparam int unsigned CONFLICT_END = 21000;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic          clk;
  logic          rst_n;
  csr_state_t    gct_csr;
  flush_t        gct_flush;
  redirect_t     fxu_redirect;
  idu_redirect_t idu_redirect;
  ftq_entry_t    ftq;
  logic          ftq_valid;
  logic          ftq_ready;
  prefetch_t     prefetch;
  fetch_packet_t fetch;
  logic          fetch_valid;
  logic          fetch_ready;
  itlb_req_t     itlb_req;
  itlb_fill_t    itlb_fill;
  sfence_t       sfence;
  pmp_req_t      pmp;
  logic [FETCH_GRANULES-1:0] pmp_fault;
  iline_req_t    iline;
  logic          iline_ready;
  iline_resp_t   iline_resp;
  logic          fence_i;
  logic          fence_i_done;
  logic          sq_empty;

  enc_ifu u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .boot_addr_i           (BOOT_ADDR),
      .gct_csr_i             (gct_csr),
      .gct_flush_i           (gct_flush),
      .fxu_redirect_i        (fxu_redirect),
      .idu_redirect_i        (idu_redirect),
      .bpu_ifu_ftq_i         (ftq),
      .bpu_ifu_ftq_valid_i   (ftq_valid),
      .ifu_bpu_ftq_ready_o   (ftq_ready),
      .bpu_ifu_prefetch_i    (prefetch),
      .ifu_idu_fetch_o       (fetch),
      .ifu_idu_fetch_valid_o (fetch_valid),
      .idu_ifu_fetch_ready_i (fetch_ready),
      .ifu_mmu_itlb_req_o    (itlb_req),
      .mmu_ifu_itlb_fill_i   (itlb_fill),
      .mmu_ifu_sfence_i      (sfence),
      .ifu_mmu_pmp_o         (pmp),
      .mmu_ifu_pmp_fault_i   (pmp_fault),
      .ifu_dcu_iline_o       (iline),
      .dcu_ifu_iline_ready_i (iline_ready),
      .dcu_ifu_iline_i       (iline_resp),
      .gct_ifu_fence_i_i     (fence_i),
      .ifu_gct_fence_i_done_o(fence_i_done),
      .lsu_gct_sq_empty_i    (sq_empty)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // MEMORY
  // ==========================================================================
  logic [7:0] mem[MEM_BYTES];

  function automatic logic [7:0] mem_byte(logic [63:0] addr);
    return mem[(addr-MEM_BASE)%MEM_BYTES];
  endfunction

  function automatic logic fetch_fault(logic [63:0] addr);
    return (addr < MEM_BASE) || (addr[15:12] == PMP_PAGE) || (addr[15:12] == ERROR_PAGE);
  endfunction

  task automatic fill_memory();
    for (int index = 0; index < MEM_BYTES; index++) begin
      mem[index] = 8'($urandom);
    end
  endtask

  // Offset of the first refused granule of a chunk, 16 when there is none
  function automatic int granule_cut(logic [63:0] chunk);
    if ((chunk >= MEM_BASE) && (chunk[15:12] == GRANULE_PAGE) && (chunk[7:4] == 4'h3)) begin
      return 8;
    end
    return 16;
  endfunction

  always_comb begin
    for (int g = 0; g < FETCH_GRANULES; g++) begin
      pmp_fault[g] = pmp.valid && ({16'b0, pmp.paddr} >= MEM_BASE)
                     && ((pmp.paddr[15:12] == PMP_PAGE)
                         || (4 * g >= granule_cut({16'b0, pmp.paddr})));
    end
  end

  // ==========================================================================
  // EXPECTED PACKETS
  // ==========================================================================
  typedef struct {
    logic [63:0] pc;
    int          first;
    int          last;
    logic        pred;
    int          pred_offset;
    logic        exc;
    logic [15:0] serial;
  } expect_t;

  expect_t expected       [$];
  logic    expect_stopped;
  int      errors;
  int      cycle;
  int      packets;
  int      fault_packets;
  int      cut_packets;
  int      pred_packets;

  // Cut one FTQ entry into the chunks the IDU must see
  task automatic expect_entry(ftq_entry_t entry);
    logic    [63:0] stop;
    logic    [63:0] position;
    logic    [63:0] chunk;
    expect_t        item;

    if (entry.taken) begin
      stop = entry.br_pc + (((mem_byte(entry.br_pc) & 8'h03) == 8'h03) ? 64'd4 : 64'd2);
    end else begin
      stop = entry.end_pc;
    end
    position = entry.start_pc;
    while (position < stop && !expect_stopped) begin
      chunk            = {position[63:4], 4'h0};
      item.pc          = chunk;
      item.first       = int'(position - chunk);
      item.last        = ((stop - chunk) > 64'd16) ? 16 : int'(stop - chunk);
      item.pred        = entry.taken && (entry.br_pc[63:4] == chunk[63:4]);
      item.pred_offset = int'(entry.br_pc[3:0]);
      item.exc         = fetch_fault(chunk) || (item.first >= granule_cut(chunk));
      item.serial      = entry.meta.ghist;
      if (!item.exc && (granule_cut(chunk) < item.last)) begin
        // Cut before the refused granule, then a fault from there
        item.last  = granule_cut(chunk);
        item.pred  = 1'b0;
        cut_packets++;
        expected.push_back(item);
        item.first = granule_cut(chunk);
        item.exc   = 1'b1;
      end
      expected.push_back(item);
      if (item.exc) begin
        expect_stopped = 1'b1;
      end
      position = chunk + 64'd16;
    end
  endtask

  task automatic check_packet(fetch_packet_t packet);
    expect_t item;

    if (expected.size() == 0) begin
      $error("cycle %0d: unexpected packet at %h", cycle, packet.pc);
      errors++;
      return;
    end
    item = expected.pop_front();
    packets++;
    if (packet.pc != item.pc || int'(packet.first) != item.first || packet.exc.valid != item.exc) begin
      $error("cycle %0d: packet %h first %0d exc %0b, expected %h first %0d exc %0b", cycle,
             packet.pc, packet.first, packet.exc.valid, item.pc, item.first, item.exc);
      errors++;
      return;
    end
    if (item.exc) begin
      fault_packets++;
      if (packet.exc.cause != EXC_INSTR_ACCESS) begin
        $error("cycle %0d: fault cause %0d", cycle, packet.exc.cause);
        errors++;
      end
      return;
    end
    if (int'(packet.last) != item.last || packet.pred_taken != item.pred
        || (item.pred && int'(packet.pred_offset) != item.pred_offset)
        || packet.meta.ghist != item.serial) begin
      $error(
          "cycle %0d: packet %h last %0d pred %0b/%0d entry %0d, expected last %0d pred %0b/%0d entry %0d",
          cycle, packet.pc, packet.last, packet.pred_taken, packet.pred_offset, packet.meta.ghist,
          item.last, item.pred, item.pred_offset, item.serial);
      errors++;
    end
    if (item.pred) begin
      pred_packets++;
    end
    for (int index = item.first; index < item.last; index++) begin
      if (packet.data[index*8+:8] != mem_byte(item.pc + 64'(index))) begin
        $error("cycle %0d: byte %h is %h, memory %h", cycle, item.pc + 64'(index),
               packet.data[index*8+:8], mem_byte(item.pc + 64'(index)));
        errors++;
        break;
      end
    end
  endtask

  // ==========================================================================
  // FTQ MODEL
  // ==========================================================================
  logic [63:0] gen_pc;
  logic [15:0] gen_serial;
  logic        gen_enable;
  int          gen_hold;
  int          taken_percent;

  function automatic logic [63:0] pick_target(logic [63:0] from);
    int          choice;
    logic [63:0] target;

    // Conflict phase: eight lines of one set, so fills keep evicting lines
    // that fetch comes back to
    if (cycle >= int'(CONFLICT_AT) && cycle < int'(CONFLICT_END)) begin
      target = MEM_BASE + 64'($urandom_range(0, 7) * 8192) + 64'($urandom_range(0, 127));
      return {target[63:1], 1'b0};
    end
    choice = $urandom_range(0, 99);
    if (choice < 2) begin
      return IO_TARGET;
    end else if (choice < 75) begin
      target = from + 64'($urandom_range(0, 1024)) - 64'd512;
    end else begin
      target = MEM_BASE + 64'($urandom_range(0, MEM_BYTES - 1));
    end
    if (target < MEM_BASE || target >= MEM_BASE + 64'(MEM_BYTES)) begin
      target = MEM_BASE + 64'($urandom_range(0, MEM_BYTES - 1));
    end
    return {target[63:1], 1'b0};
  endfunction

  function automatic ftq_entry_t make_entry(logic [63:0] start, logic [15:0] serial);
    ftq_entry_t        entry;
    logic       [63:0] block_end;
    int                halves;

    entry            = '0;
    block_end        = {start[63:5], 5'b0} + 64'd32;
    entry.start_pc   = start;
    entry.meta.ghist = serial;
    if (taken_percent == 0 && start >= BOOT_ADDR + 64'd2048) begin
      // Warm-up loop over the first 2 KiB after the boot address
      entry.taken   = 1'b1;
      entry.br_pc   = block_end - 64'd2;
      entry.br_kind = BRK_JAL;
      entry.end_pc  = block_end + 64'd2;
      entry.target  = BOOT_ADDR;
    end else if (int'($urandom_range(0, 99)) < taken_percent) begin
      halves        = int'((block_end - start) >> 1);
      entry.taken   = 1'b1;
      entry.br_pc   = start + 64'(2 * $urandom_range(0, halves - 1));
      entry.br_kind = BRK_JAL;
      entry.end_pc  = entry.br_pc + 64'd4;
      entry.target  = pick_target(start);
    end else begin
      entry.end_pc = block_end;
      entry.target = block_end;
    end
    return entry;
  endfunction

  // ==========================================================================
  // DCU MODEL
  // ==========================================================================
  typedef struct {
    logic        buf_id;
    logic [41:0] line;
    int          ready_at;
  } line_job_t;

  line_job_t        jobs              [$];
  logic      [ 1:0] outstanding;
  int               beat;
  int               line_requests;
  int               line_errors;
  int               prefetch_fills;

  // ==========================================================================
  // STIMULUS AND CHECKS
  // ==========================================================================
  int               redirect_at;
  int               redirect_kind;
  logic      [63:0] redirect_target;
  logic             fence_active;
  int               fence_drain_at;
  int               fence_started_at;
  logic             fence_done_seen;
  logic             unchecked;
  int               fences;
  int               fence_dones;
  int               latency_probe;
  int               latency_checks;
  int               redirect_cycle;
  int               last_packet_cycle;
  logic             forced_ready;
  logic             in_reset;
  logic             ftq_taken;
  int               stream_packets;
  int               walk_probe_until;
  int               walk_probes;

  task automatic clear_inputs();
    gct_flush    = '0;
    fxu_redirect = '0;
    idu_redirect = '0;
  endtask

  // Every redirect empties the FTQ model and the expected stream
  task automatic fire_redirect(int kind, logic [63:0] target, logic stop);
    clear_inputs();
    unique case (kind)
      0: begin
        gct_flush.valid = 1'b1;
        gct_flush.pc    = target;
      end
      1: begin
        fxu_redirect.valid  = 1'b1;
        fxu_redirect.target = target;
      end
      default: begin
        idu_redirect.valid = 1'b1;
        idu_redirect.pc    = target;
        idu_redirect.stop  = stop;
      end
    endcase
    expected.delete();
    expect_stopped = 1'b0;
    gen_pc         = target;
    gen_enable     = !stop;
    gen_hold       = 1;
    ftq_valid      = 1'b0;
    ftq_taken      = 1'b0;
    redirect_cycle = cycle;
    redirect_at    = stop ? cycle + int'($urandom_range(5, 40)) : 0;
  endtask

  initial begin
    errors            = 0;
    packets           = 0;
    fault_packets     = 0;
    cut_packets       = 0;
    pred_packets      = 0;
    cycle             = 0;
    line_requests     = 0;
    line_errors       = 0;
    prefetch_fills    = 0;
    fences            = 0;
    fence_dones       = 0;
    latency_checks    = 0;
    latency_probe     = -1;
    last_packet_cycle = 0;
    fill_memory();

    gct_csr     = '0;
    prefetch    = '0;
    itlb_fill   = '0;
    sfence      = '0;
    fence_i     = 1'b0;
    sq_empty    = 1'b1;
    iline_ready = 1'b0;
    iline_resp  = '0;
    fetch_ready = 1'b0;
    ftq         = '0;
    ftq_valid   = 1'b0;
    clear_inputs();
    rst_n            = 1'b0;
    in_reset         = 1'b1;
    outstanding      = '0;
    beat             = 0;
    redirect_at      = 0;
    fence_active     = 1'b0;
    unchecked        = 1'b0;
    forced_ready     = 1'b0;
    ftq_taken        = 1'b0;
    stream_packets   = 0;
    walk_probe_until = 100;
    walk_probes      = 0;
    expect_stopped   = 1'b0;
    gen_pc           = BOOT_ADDR;
    gen_serial       = '0;
    gen_enable       = 1'b0;
    gen_hold         = 0;
    taken_percent    = 0;

    repeat (3) @(negedge clk);
    rst_n    = 1'b1;
    in_reset = 1'b0;

    while (cycle < CYCLES) begin
      @(negedge clk);
      cycle++;
      clear_inputs();
      if (ftq_taken) begin
        ftq_valid = 1'b0;
        ftq_taken = 1'b0;
      end

      // Prefetch hints to random lines, outside the streaming window because
      // a fill holds F0 back
      prefetch = '0;
      if (cycle > int'(RANDOM_AT) && !in_reset && $urandom_range(0, 15) == 0) begin
        prefetch.valid = 1'b1;
        prefetch.addr  = MEM_BASE + 64'($urandom_range(0, MEM_BYTES - 1));
      end

      // RESET IN MID-TRAFFIC
      if (cycle == RESET_AT) begin
        rst_n = 1'b0;
        in_reset = 1'b1;
      end else if (cycle == RESET_AT + 3) begin
        rst_n    = 1'b1;
        in_reset = 1'b0;
        jobs.delete();
        outstanding = '0;
        beat        = 0;
        expected.delete();
        expect_stopped    = 1'b0;
        gen_pc            = BOOT_ADDR;
        gen_enable        = 1'b0;
        ftq_valid         = 1'b0;
        fence_active      = 1'b0;
        fence_i           = 1'b0;
        sq_empty          = 1'b1;
        unchecked         = 1'b0;
        redirect_at       = 0;
        iline_resp        = '0;
        last_packet_cycle = cycle;
        walk_probe_until  = cycle + 100;
      end
      if (in_reset) begin
        ftq_valid   = 1'b0;
        iline_resp  = '0;
        fetch_ready = 1'b0;
        continue;
      end

      // An entry offered while the tags are walked must wait
      if (cycle < walk_probe_until) begin
        ftq          = '0;
        ftq.start_pc = MEM_BASE + 64'h8000;
        ftq.end_pc   = MEM_BASE + 64'h8020;
        ftq_valid    = 1'b1;
      end else if (cycle == walk_probe_until) begin
        ftq_valid = 1'b0;
      end

      // The FTQ starts at the boot address once the tag walk is over
      if (cycle == 140 || cycle == RESET_AT + 140) begin
        gen_enable = 1'b1;
        gen_hold   = 0;
      end

      // LATENCY PROBES
      // Lines near the boot address are cached by now; a redirect in cycle c
      // must give a packet to the IDU in cycle c + 3
      forced_ready = (cycle >= LATENCY_AT) && (cycle < RANDOM_AT);
      if (forced_ready && (cycle - LATENCY_AT) % 100 == 0) begin
        fire_redirect(int'((cycle / 100) % 3), BOOT_ADDR + 64'(((cycle - LATENCY_AT) / 100) * 38),
                      1'b0);
        latency_probe = cycle;
      end
      if (cycle == RANDOM_AT) begin
        taken_percent = 35;
      end

      // RANDOM REDIRECTS
      if (!forced_ready && !fence_active && cycle > RANDOM_AT && cycle > walk_probe_until + 50) begin
        if (redirect_at != 0 && cycle >= redirect_at) begin
          fire_redirect(int'($urandom_range(0, 2)), pick_target(gen_pc), 1'b0);
        end else if ($urandom_range(
                0, (cycle >= int'(CONFLICT_AT) && cycle < int'(CONFLICT_END)) ? 24 : 199
            ) == 0) begin
          redirect_kind   = int'($urandom_range(0, 2));
          redirect_target = pick_target(gen_pc);
          fire_redirect(redirect_kind, redirect_target, (redirect_kind == 2) && ($urandom_range(0, 3
                        ) == 0));
        end
      end

      // FENCE.I
      // Memory is rewritten while the SQ drains; nothing fetched between the
      // request and the refetch that follows it is checked
      if (!fence_active && cycle > RANDOM_AT && (cycle % FENCE_PERIOD) == 0) begin
        fence_active     = 1'b1;
        fence_i          = 1'b1;
        sq_empty         = 1'b0;
        unchecked        = 1'b1;
        fence_drain_at   = cycle + int'($urandom_range(5, 40));
        fence_started_at = cycle;
        fence_done_seen  = 1'b0;
        fences++;
      end else if (fence_active) begin
        if (!sq_empty && cycle >= fence_drain_at) begin
          fill_memory();
          sq_empty = 1'b1;
        end
        if (fence_done_seen) begin
          fence_i      = 1'b0;
          fence_active = 1'b0;
          unchecked    = 1'b0;
          fire_redirect(0, pick_target(gen_pc), 1'b0);
        end else if (cycle - fence_started_at > 2000) begin
          $error("cycle %0d: FENCE.I never completed", cycle);
          errors++;
          fence_active = 1'b0;
          fence_i      = 1'b0;
        end
      end

      // FTQ OFFER
      if (gen_enable && !ftq_valid) begin
        if (gen_hold > 0) begin
          gen_hold--;
        end else if ($urandom_range(0, 9) != 0 || forced_ready) begin
          gen_serial++;
          ftq       = make_entry(gen_pc, gen_serial);
          ftq_valid = 1'b1;
          gen_pc    = ftq.taken ? ftq.target : ftq.end_pc;
        end
      end

      // IDU AND DCU READY
      fetch_ready = forced_ready || ($urandom_range(0, 99) < 85);
      iline_ready = ($urandom_range(0, 99) < 70);

      // DCU BEATS
      iline_resp  = '0;
      if (jobs.size() != 0 && cycle >= jobs[0].ready_at) begin
        iline_resp.valid  = 1'b1;
        iline_resp.buf_id = jobs[0].buf_id;
        iline_resp.beat   = 2'(beat);
        iline_resp.last   = (beat == 3);
        for (int index = 0; index < 16; index++) begin
          iline_resp.data[index*8+:8] =
              mem_byte({16'b0, jobs[0].line, 6'b0} + 64'(beat * 16 + index));
        end
        iline_resp.err = (jobs[0].line[9:6] == ERROR_PAGE) && (beat == 2);
        if (iline_resp.err) begin
          line_errors++;
        end
        if (beat == 3) begin
          outstanding[jobs[0].buf_id] = 1'b0;
          void'(jobs.pop_front());
          beat = 0;
        end else begin
          beat++;
          if ($urandom_range(0, 3) == 0) begin
            jobs[0].ready_at = cycle + 2;
          end
        end
      end

      // HANDSHAKES
      #1;
      if (cycle < walk_probe_until) begin
        walk_probes++;
        if (ftq_ready) begin
          $error("cycle %0d: FTQ entry taken during the tag walk", cycle);
          errors++;
        end
      end
      if (ftq_valid && ftq_ready && cycle >= walk_probe_until) begin
        if (!unchecked) begin
          expect_entry(ftq);
        end
        ftq_taken = 1'b1;
      end

      if (u_dut.prefetch_alloc) begin
        prefetch_fills++;
      end

      if (iline.valid && iline_ready) begin
        if (outstanding[iline.buf_id]) begin
          $error("cycle %0d: second request on miss buffer %0d", cycle, iline.buf_id);
          errors++;
        end
        outstanding[iline.buf_id] = 1'b1;
        line_requests++;
        jobs.push_back('{buf_id: iline.buf_id, line: iline.line,
                       ready_at: cycle + int'($urandom_range(4, 25))});
      end

      if (fence_i_done) begin
        fence_dones++;
        if (!fence_active || !sq_empty || fence_done_seen) begin
          $error("cycle %0d: FENCE.I done out of turn", cycle);
          errors++;
        end
        fence_done_seen = 1'b1;
      end

      if (fetch_valid && fetch_ready) begin
        last_packet_cycle = cycle;
        if (forced_ready) begin
          stream_packets++;
        end
        if (latency_probe >= 0) begin
          latency_checks++;
          if (cycle - latency_probe != 3) begin
            $error("cycle %0d: first packet %0d cycles after the redirect", cycle,
                   cycle - latency_probe);
            errors++;
          end
          latency_probe = -1;
        end
        if (unchecked) begin
          expected.delete();
        end else begin
          check_packet(fetch);
        end
      end
      if (latency_probe >= 0 && cycle - latency_probe > 3) begin
        $error("cycle %0d: no packet 3 cycles after the redirect", cycle);
        errors++;
        latency_probe = -1;
      end

      // A fault stops fetch, so the GCT's flush is modelled a few cycles later
      if (expect_stopped && expected.size() == 0 && redirect_at == 0) begin
        redirect_at = cycle + int'($urandom_range(3, 12));
      end
      if (!gen_enable && redirect_at == 0 && !fence_active && cycle > RANDOM_AT
          && cycle > walk_probe_until + 50) begin
        redirect_at = cycle + 5;
      end

      if (cycle - last_packet_cycle > int'(STALL_LIMIT)) begin
        $error("cycle %0d: no packet for %0d cycles", cycle, STALL_LIMIT);
        errors++;
        last_packet_cycle = cycle;
      end
    end

    // SUMMARY
    $display(
        "packets %0d (predicted %0d, faults %0d), line requests %0d (errors %0d), fences %0d/%0d, latency checks %0d",
        packets, pred_packets, fault_packets, line_requests, line_errors, fence_dones, fences,
        latency_checks);
    $display("packets while the IDU is always ready: %0d in %0d cycles", stream_packets,
             RANDOM_AT - LATENCY_AT);
    $display("FTQ offers refused during the tag walks: %0d", walk_probes);
    $display("packets cut before a refused PMP granule: %0d", cut_packets);
    if (cut_packets == 0) begin
      $error("no packet was cut before a refused PMP granule");
      errors++;
    end
    $display("prefetch fills: %0d", prefetch_fills);

    // Each probe loses three cycles to the redirect; the rest stream one chunk a cycle
    if (stream_packets < int'(RANDOM_AT - LATENCY_AT) - 4 * int'((RANDOM_AT - LATENCY_AT) / 100)) begin
      $error("fetch does not stream one chunk a cycle");
      errors++;
    end
    if (walk_probes < 150 || packets < 5000 || fault_packets == 0 || pred_packets < 500 || line_errors == 0
        || fence_dones != fences || fences < 5 || latency_checks < 10 || prefetch_fills < 20) begin
      $error("coverage of the run is short");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  // ==========================================================================
  // OUTPUTS IN RESET
  // ==========================================================================
  // F1 only holds a chunk that F0 issued, so no PMP or line request is made
  // while reset is held
  always @(posedge clk) begin
    if (!rst_n && (pmp.valid || iline.valid)) begin
      $error("cycle %0d: request in reset (pmp %b, line %b)", cycle, pmp.valid, iline.valid);
      errors++;
    end
  end

  // ==========================================================================
  // WATCHDOG
  // ==========================================================================
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED (watchdog)");
    $finish;
  end

endmodule

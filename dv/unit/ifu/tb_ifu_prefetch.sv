// Prefetch hints and next-line prefetch in translated fetch, with redirects, FENCE.I and SFENCE.VMA.
module tb_ifu_prefetch;

  import enc_pkg::*;

  // ==========================================================================
  // SETTINGS
  // ==========================================================================
  // Not canonical in Sv39 and Sv48 and above the physical range in M mode, so
  // fetch faults there without a walk or a line request
  localparam logic [63:0] STOP_VA = 64'h0001_0000_0000_0000;
  localparam logic [63:0] VA_BASE = 64'h0000_0000_1000_0000;
  localparam logic [63:0] SUPER_VA = 64'h0000_0000_4000_0000;
  localparam logic [47:0] SUPER_PA = 48'h0000_8080_0000;
  localparam logic [15:0] ASID = 16'd5;
  localparam int unsigned WALK_LATENCY = 6;
  localparam int unsigned PATH_LIMIT = 3000;
  localparam int unsigned QUIET_CYCLES = 40;
  localparam int unsigned QUIET_LIMIT = 3000;
  localparam int unsigned RANDOM_ITERATIONS = 400;
  localparam int unsigned WATCHDOG = 400000;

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
      .boot_addr_i           (STOP_VA),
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

  int cycle;
  int errors;

  // ==========================================================================
  // MEMORY
  // ==========================================================================
  typedef logic [PADDR_W-1:LINE_OFF_W] line_t;
  typedef logic [VADDR_W-1:12] vpn_t;
  typedef logic [PADDR_W-1:12] frame_t;

  int line_version[line_t];  // bumped when a line is rewritten

  function automatic logic [7:0] mem_byte(logic [PADDR_W-1:0] pa);
    logic [63:0] mix;
    int          version;

    version = 0;
    if (line_version.exists(pa[PADDR_W-1:LINE_OFF_W])) begin
      version = line_version[pa[PADDR_W-1:LINE_OFF_W]];
    end
    mix = ({16'b0, pa} + 64'(version) * 64'h0000_0100_0000_0001) * 64'h9E37_79B9_7F4A_7C15;
    return mix[47:40];
  endfunction

  function automatic logic [LINE_BYTES*8-1:0] line_data(line_t line);
    logic [LINE_BYTES*8-1:0] data;

    for (int index = 0; index < LINE_BYTES; index++) begin
      data[index*8+:8] = mem_byte({line, 6'b0} + PADDR_W'(index));
    end
    return data;
  endfunction

  // ==========================================================================
  // PAGE TABLE, ITLB CONTENTS AND PMP
  // ==========================================================================
  typedef struct packed {
    frame_t frame;
    logic   x;
    logic   u;
  } page_t;

  page_t page_table[vpn_t];
  page_t itlb_model[vpn_t];  // what the ITLB holds, from fills and fences seen
  logic [ASID_W-1:0] itlb_asid[vpn_t];
  bit    super_vpn[vpn_t];   // 4 KiB pieces of the one 2 MiB page
  bit    no_walk[vpn_t];     // pages that only hints and next-line prefetch reach
  bit    no_read[frame_t];   // frames that no line request may touch
  bit    walk_reported[vpn_t];
  bit    read_reported[line_t];
  logic  walk_forbidden;      // fetch is stopped, so no walk may start
  logic  walk_forbidden_seen;

  // PMP refuses execution in these halves of two frames
  function automatic logic pmp_refused(logic [PADDR_W-1:0] pa);
    return (pa < IO_LIMIT)
           || ((pa >= 48'h8040_1000) && (pa < 48'h8040_1800))
           || ((pa >= 48'h8040_5800) && (pa < 48'h8040_6000));
  endfunction

  always_comb begin
    for (int g = 0; g < FETCH_GRANULES; g++) begin
      pmp_fault[g] = pmp.valid && pmp_refused(pmp.paddr + PADDR_W'(4 * g));
    end
  end

  function automatic logic translated();
    return (gct_csr.priv != PRIV_M)
           && ((gct_csr.satp_mode == SATP_MODE_SV39) || (gct_csr.satp_mode == SATP_MODE_SV48));
  endfunction

  function automatic logic canonical(logic [63:0] va);
    if (gct_csr.satp_mode == SATP_MODE_SV48) begin
      return (va[63:47] == '0) || (va[63:47] == '1);
    end
    return (va[63:38] == '0) || (va[63:38] == '1);
  endfunction

  function automatic logic page_allows(page_t page);
    return page.x && (page.u == (gct_csr.priv == PRIV_U));
  endfunction

  // A prefetch is judged on the first 16 bytes of its line
  function automatic logic line_pmp_refused(line_t line);
    for (int g = 0; g < FETCH_GRANULES; g++) begin
      if (pmp_refused({line, 6'b0} + PADDR_W'(4 * g))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic line_refused(line_t line);
    return no_read.exists(line[PADDR_W-1:12]) || line_pmp_refused(line);
  endfunction

  task automatic map_page(int index, logic [PADDR_W-1:0] pa, logic x, logic u);
    page_table[vpn_t'((VA_BASE >> 12) + 64'(index))] = '{frame: pa[PADDR_W-1:12], x: x, u: u};
  endtask

  function automatic logic [63:0] page_va(int index);
    return VA_BASE + 64'(index) * 64'd4096;
  endfunction

  // ==========================================================================
  // REFERENCE MODEL
  // ==========================================================================
  // Outcome of a prefetch of the line holding va, under the ITLB as the
  // model sees it. Only a hit that allows fetch, in a region that PMP allows,
  // reads a line, and only when the line is not cached.
  typedef enum int {
    FATE_FETCH,
    FATE_CACHED,
    FATE_RANGE,
    FATE_ITLB_MISS,
    FATE_PAGE,
    FATE_PMP
  } fate_e;

  bit   cached[line_t];

  function automatic fate_e prefetch_fate(logic [63:0] va, output line_t line);
    logic [PADDR_W-1:0] pa;
    page_t              page;

    line = '0;
    if (translated()) begin
      if (!canonical(va)) begin
        return FATE_RANGE;
      end
      if (!itlb_model.exists(va[63:12]) || itlb_asid[va[63:12]] != gct_csr.satp_asid) begin
        return FATE_ITLB_MISS;
      end
      page = itlb_model[va[63:12]];
      if (!page_allows(page)) begin
        return FATE_PAGE;
      end
      pa = {page.frame, va[11:0]};
    end else begin
      if (va[63:PADDR_W] != '0) begin
        return FATE_RANGE;
      end
      pa = va[PADDR_W-1:0];
    end
    if (pa < IO_LIMIT) begin
      return FATE_RANGE;
    end
    line = pa[PADDR_W-1:LINE_OFF_W];
    if (line_pmp_refused(line)) begin
      return FATE_PMP;
    end
    if (cached.exists(line)) begin
      return FATE_CACHED;
    end
    return FATE_FETCH;
  endfunction

  // Translation that demand fetch will see: the ITLB entry, else the walk
  function automatic logic demand_translate(logic [63:0] va, output logic [PADDR_W-1:0] pa,
                                            output exc_cause_e cause);
    page_t page;

    pa    = '0;
    cause = EXC_INSTR_ACCESS;
    if (translated()) begin
      cause = EXC_INSTR_PAGE;
      if (!canonical(va)) begin
        return 1'b0;
      end
      if (itlb_model.exists(va[63:12])) begin
        page = itlb_model[va[63:12]];
      end else if (page_table.exists(va[63:12])) begin
        page = page_table[va[63:12]];
      end else begin
        return 1'b0;
      end
      if (!page_allows(page)) begin
        return 1'b0;
      end
      pa = {page.frame, va[11:0]};
    end else begin
      if (va[63:PADDR_W] != '0) begin
        return 1'b0;
      end
      pa = va[PADDR_W-1:0];
    end
    cause = EXC_INSTR_ACCESS;
    return !pmp_refused(pa);
  endfunction

  // Lines each phase must request, and lines it may request
  int    phase_expect[line_t];
  int    phase_seen[line_t];
  string phase_name;
  int    phase_start;
  int    hints_sent;
  int    hints_dropped;
  int    hints_fetched;
  int    next_lines_fetched;
  int    next_lines_dropped;
  int    phases;

  task automatic begin_phase(string name);
    walk_forbidden      = 1'b0;
    walk_forbidden_seen = 1'b0;
    phase_name  = name;
    phase_start = cycle;
    phase_expect.delete();
    phase_seen.delete();
    phases++;
  endtask

  // The cases never put more than four lines into one set, so that the
  // model needs no replacement order
  task automatic expect_line(line_t line);
    int in_set;

    phase_expect[line] = phase_expect.exists(line) ? phase_expect[line] + 1 : 1;
    cached[line]       = 1'b1;
    in_set             = 0;
    foreach (cached[other]) begin
      if (other[12:6] == line[12:6]) begin
        in_set++;
      end
    end
    if (in_set > 4) begin
      $error("%s: the cases put %0d lines into set %0d", phase_name, in_set, line[12:6]);
      errors++;
    end
  endtask

  // Demand fetch of one line: a miss reads it and offers the next line to
  // the prefetcher under the same rule as a hint. With a prefetch fill out,
  // the next line waits in P2 until that fill ends.
  task automatic model_demand_line(logic [63:0] va);
    logic       [PADDR_W-1:0] pa;
    exc_cause_e               cause;
    line_t                    next;
    fate_e                    fate;

    if (translated() && canonical(va) && !itlb_model.exists(va[63:12])
        && page_table.exists(va[63:12])) begin
      itlb_model[va[63:12]] = page_table[va[63:12]];
      itlb_asid[va[63:12]]  = gct_csr.satp_asid;
      if (super_vpn.exists(va[63:12])) begin
        foreach (super_vpn[vpn]) begin
          itlb_model[vpn] = page_table[vpn];
          itlb_asid[vpn]  = gct_csr.satp_asid;
        end
      end
    end
    if (!demand_translate(va, pa, cause)) begin
      return;
    end
    if (cached.exists(pa[PADDR_W-1:LINE_OFF_W])) begin
      return;
    end
    expect_line(pa[PADDR_W-1:LINE_OFF_W]);
    fate = prefetch_fate({va[63:6], 6'b0} + 64'd64, next);
    if (fate == FATE_FETCH) begin
      expect_line(next);
      next_lines_fetched++;
    end else if (fate != FATE_CACHED) begin
      next_lines_dropped++;
    end
  endtask

  task automatic end_phase();
    foreach (phase_expect[line]) begin
      if (!phase_seen.exists(line)) begin
        $error("%s (cycles %0d-%0d): line %h was not requested", phase_name, phase_start, cycle,
               {line, 6'b0});
        errors++;
      end
    end
    foreach (phase_seen[line]) begin
      if (!phase_expect.exists(line)) begin
        $error("%s (cycles %0d-%0d): line %h requested, the model expects no request", phase_name,
               phase_start, cycle, {line, 6'b0});
        errors++;
      end else if (phase_seen[line] != phase_expect[line]) begin
        $error("%s: line %h requested %0d times, the model expects %0d", phase_name, {line, 6'b0},
               phase_seen[line], phase_expect[line]);
        errors++;
      end
    end
  endtask

  // ==========================================================================
  // EXPECTED PACKETS
  // ==========================================================================
  typedef struct {
    logic [63:0]        pc;
    logic [PADDR_W-1:0] pa;
    int                 first;
    int                 last;
    logic               pred;
    int                 pred_offset;
    logic               exc;
    exc_cause_e         cause;
    logic [15:0]        serial;
  } expect_t;

  expect_t expected[$];
  logic    error_chunk_armed;  // the next chunk of error_chunk_line takes a fill error
  line_t   error_chunk_line;
  logic    expect_stopped;
  logic    stop_seen;
  int      packets;
  int      fault_packets;

  function automatic logic [7:0] va_byte(logic [63:0] va);
    logic       [PADDR_W-1:0] pa;
    exc_cause_e               cause;

    void'(demand_translate(va, pa, cause));
    return mem_byte(pa);
  endfunction

  task automatic expect_entry(ftq_entry_t entry);
    logic       [63:0]        stop;
    logic       [63:0]        position;
    logic       [63:0]        chunk;
    logic       [PADDR_W-1:0] pa;
    exc_cause_e               cause;
    expect_t                  item;

    if (entry.taken) begin
      stop = entry.br_pc + (((va_byte(entry.br_pc) & 8'h03) == 8'h03) ? 64'd4 : 64'd2);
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
      item.exc         = !demand_translate(chunk, pa, cause);
      item.cause       = cause;
      if (!item.exc && error_chunk_armed && pa[PADDR_W-1:LINE_OFF_W] == error_chunk_line) begin
        item.exc          = 1'b1;
        item.cause        = EXC_INSTR_ACCESS;
        error_chunk_armed = 1'b0;
      end
      item.pa          = pa;
      item.serial      = entry.meta.ghist;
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
      $error("cycle %0d: unexpected packet at %h (exc %0b)", cycle, packet.pc, packet.exc.valid);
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
      if (item.pc == STOP_VA) begin
        stop_seen = 1'b1;
      end
      if (packet.exc.cause != item.cause) begin
        $error("cycle %0d: packet %h fault cause %0d, expected %0d", cycle, packet.pc,
               packet.exc.cause, item.cause);
        errors++;
      end
      return;
    end
    if (int'(packet.last) != item.last || packet.pred_taken != item.pred
        || (item.pred && int'(packet.pred_offset) != item.pred_offset)
        || packet.meta.ghist != item.serial) begin
      $error("cycle %0d: packet %h last %0d pred %0b/%0d entry %0d, expected last %0d pred %0b/%0d entry %0d",
             cycle, packet.pc, packet.last, packet.pred_taken, packet.pred_offset,
             packet.meta.ghist, item.last, item.pred, item.pred_offset, item.serial);
      errors++;
    end
    for (int index = item.first; index < item.last; index++) begin
      if (packet.data[index*8+:8] != mem_byte(item.pa + PADDR_W'(index))) begin
        $error("cycle %0d: byte at %h (pa %h) is %h, memory %h", cycle, item.pc + 64'(index),
               item.pa + PADDR_W'(index), packet.data[index*8+:8],
               mem_byte(item.pa + PADDR_W'(index)));
        errors++;
        break;
      end
    end
  endtask

  // ==========================================================================
  // FTQ MODEL
  // ==========================================================================
  ftq_entry_t  ftq_plan[$];
  logic [15:0] serial;

  function automatic ftq_entry_t block_entry(logic [63:0] start, logic [63:0] block_end);
    ftq_entry_t entry;

    serial++;
    entry            = '0;
    entry.start_pc   = start;
    entry.end_pc     = block_end;
    entry.target     = block_end;
    entry.meta.ghist = serial;
    return entry;
  endfunction

  // Sequential blocks from start, a taken jump ending at stop_at to STOP_VA,
  // and the block at STOP_VA, whose fault stops fetch
  task automatic plan_path(logic [63:0] start, logic [63:0] stop_at);
    logic       [63:0] position;
    logic       [63:0] block_end;
    ftq_entry_t        entry;

    ftq_plan.delete();
    position = start;
    while (position < stop_at) begin
      block_end = {position[63:5], 5'b0} + 64'd32;
      if (block_end >= stop_at) begin
        entry         = block_entry(position, stop_at);
        entry.taken   = 1'b1;
        entry.br_kind = BRK_JAL;
        entry.br_pc   = stop_at - 64'd4;
        entry.target  = STOP_VA;
      end else begin
        entry = block_entry(position, block_end);
      end
      ftq_plan.push_back(entry);
      position = block_end;
    end
    ftq_plan.push_back(block_entry(STOP_VA, STOP_VA + 64'd32));
  endtask

  // ==========================================================================
  // MMU MODEL
  // ==========================================================================
  logic        walk_busy;
  logic [63:0] walk_va;
  int          walk_due;
  int          walks;
  int          walks_refused;

  function automatic itlb_fill_t walk_result(logic [63:0] va);
    itlb_fill_t fill;
    page_t      page;

    fill       = '0;
    fill.valid = 1'b1;
    fill.vaddr = va;
    fill.size  = PAGE_4K;
    fill.asid  = gct_csr.satp_asid;
    if (!translated()) begin
      fill.ppn = va[PADDR_W-1:12];
      fill.r   = 1'b1;
      fill.w   = 1'b1;
      fill.x   = 1'b1;
      fill.g   = 1'b1;
      fill.u   = (gct_csr.priv == PRIV_U);
    end else if (!canonical(va) || !page_table.exists(va[63:12])) begin
      fill.exc.valid = 1'b1;
      fill.exc.cause = EXC_INSTR_PAGE;
    end else begin
      page     = page_table[va[63:12]];
      fill.ppn = page.frame;
      fill.r   = 1'b1;
      fill.x   = page.x;
      fill.u   = page.u;
      if (super_vpn.exists(va[63:12])) begin
        fill.size = PAGE_2M;
        fill.ppn  = {page.frame[PADDR_W-1:21], 9'b0};
      end
    end
    return fill;
  endfunction

  // ==========================================================================
  // DCU MODEL
  // ==========================================================================
  typedef struct {
    logic                    buf_id;
    line_t                   line;
    int                      ready_at;
    logic [LINE_BYTES*8-1:0] data;
    int                      requested_at;
  } line_job_t;

  line_job_t jobs[$];
  int        job_active;  // index of the job whose beats are being sent, -1 when none
  int        beat;
  logic      hold_enable;
  line_t     hold_line;
  int        hold_until;  // release cycle, 0 to hold until cleared
  line_t     hold_second;
  logic      dcu_block;   // keep line requests waiting on the channel
  logic      dcu_ready;   // take every line request at once
  logic      idu_hold;    // the IDU takes no packet
  int        packets_at_hold;
  logic      error_enable;  // the next fill of error_line has an error beat
  line_t     error_line;
  logic [1:0] outstanding;
  int        line_requests;
  int        fence_started_at;
  logic      fence_seen_done;

  // ==========================================================================
  // RANDOM TRAFFIC STATE
  // ==========================================================================
  logic random_hints;
  int   random_paths;
  int   random_fences;
  int   random_sfences;
  int   random_remaps;
  int   spare_frame;
  line_t refetch_lines[$];  // lines rewritten under a FENCE.I while their fill was out
  int    retired_at[frame_t]; // frames a fence has unmapped, from this cycle
  int    hint_page;
  int    random_fault_paths;
  int    refetches;

  // ==========================================================================
  // DRIVERS
  // ==========================================================================
  // Every input is driven at the falling edge. The sequence calls step()
  // once a cycle and then may set one-cycle inputs of its own.
  task automatic step();
    @(negedge clk);
    prefetch     = '0;
    gct_flush    = '0;
    fxu_redirect = '0;
    idu_redirect = '0;
    sfence       = '0;
    itlb_fill    = '0;
    iline_resp   = '0;

    // FTQ offer
    ftq_valid = (ftq_plan.size() != 0);
    ftq       = (ftq_plan.size() != 0) ? ftq_plan[0] : '0;

    // Walk answer
    if (walk_busy && cycle >= walk_due) begin
      itlb_fill = walk_result(walk_va);
      walk_busy = 1'b0;
      if (!itlb_fill.exc.valid && translated()) begin
        itlb_model[walk_va[63:12]] = page_table[walk_va[63:12]];
        itlb_asid[walk_va[63:12]]  = gct_csr.satp_asid;
        if (super_vpn.exists(walk_va[63:12])) begin
          foreach (super_vpn[vpn]) begin
            itlb_model[vpn] = page_table[vpn];
            itlb_asid[vpn]  = gct_csr.satp_asid;
          end
        end
      end
    end

    // Line beats, one job at a time
    if (hold_enable && hold_until != 0 && cycle >= hold_until) begin
      hold_enable = 1'b0;
    end
    if (job_active < 0) begin
      for (int index = 0; index < jobs.size(); index++) begin
        if (cycle >= jobs[index].ready_at
            && !(hold_enable && (jobs[index].line == hold_line || jobs[index].line == hold_second))) begin
          job_active = index;
          beat       = 0;
          break;
        end
      end
    end
    if (job_active >= 0) begin
      iline_resp.valid  = 1'b1;
      iline_resp.buf_id = jobs[job_active].buf_id;
      iline_resp.beat   = 2'(beat);
      iline_resp.last   = (beat == 3);
      iline_resp.data   = jobs[job_active].data[beat*AXI_DATA_W+:AXI_DATA_W];
      if (error_enable && jobs[job_active].line == error_line && beat == 2) begin
        iline_resp.err = 1'b1;
        error_enable   = 1'b0;
      end
      if (beat == 3) begin
        outstanding[jobs[job_active].buf_id] = 1'b0;
        jobs.delete(job_active);
        job_active = -1;
      end else begin
        beat++;
      end
    end

    fetch_ready = ($urandom_range(0, 9) != 0) && !idu_hold;
    if (!idu_hold) begin
      packets_at_hold = packets;
    end
    iline_ready = !dcu_block && (dcu_ready || $urandom_range(0, 3) != 0);

    if (random_hints && $urandom_range(0, 5) == 0) begin
      send_hint(random_hint_va());
    end
  endtask

  task automatic fire_redirect(logic [63:0] target, int kind);
    unique case (kind)
      0: begin
        gct_flush.valid = 1'b1;
        gct_flush.kind  = FLUSH_REFETCH;
        gct_flush.pc    = target;
      end
      1: begin
        fxu_redirect.valid  = 1'b1;
        fxu_redirect.target = target;
      end
      default: begin
        idu_redirect.valid = 1'b1;
        idu_redirect.pc    = target;
      end
    endcase
    expected.delete();
    expect_stopped = 1'b0;
    stop_seen      = 1'b0;
    ftq_plan.delete();
    ftq_valid = 1'b0;
  endtask

  task automatic send_hint(logic [63:0] va);
    prefetch.valid = 1'b1;
    prefetch.addr  = va;
    hints_sent++;
  endtask

  // The MMU discards a walk in flight at a fence, so a walk answer given
  // in the fence's own cycle is taken back, with what the model took from it
  task automatic withdraw_fill();
    if (itlb_fill.valid) begin
      if (!itlb_fill.exc.valid && translated()) begin
        itlb_model.delete(itlb_fill.vaddr[63:12]);
        if (super_vpn.exists(itlb_fill.vaddr[63:12])) begin
          foreach (super_vpn[vpn]) begin
            itlb_model.delete(vpn);
          end
        end
      end
      itlb_fill = '0;
    end
  endtask

  task automatic send_sfence(logic has_addr, logic [63:0] va);
    vpn_t removed[$];

    withdraw_fill();
    sfence.valid    = 1'b1;
    sfence.has_addr = has_addr;
    sfence.vaddr    = va;
    foreach (itlb_model[vpn]) begin
      if (!has_addr || vpn == va[63:12]
          || (super_vpn.exists(vpn) && super_vpn.exists(va[63:12]))) begin
        removed.push_back(vpn);
      end
    end
    foreach (removed[index]) begin
      itlb_model.delete(removed[index]);
    end
    // A walk in flight is discarded with its fill
    walk_busy = 1'b0;
  endtask

  // SFENCE.VMA of every non-global entry of one ASID
  task automatic send_sfence_asid(logic [ASID_W-1:0] asid);
    vpn_t removed[$];

    withdraw_fill();
    sfence.valid    = 1'b1;
    sfence.has_asid = 1'b1;
    sfence.asid     = asid;
    foreach (itlb_model[vpn]) begin
      if (itlb_asid[vpn] == asid) begin
        removed.push_back(vpn);
      end
    end
    foreach (removed[index]) begin
      itlb_model.delete(removed[index]);
    end
    walk_busy = 1'b0;
  endtask

  // Wait until the line channel, the walker and the DCU have been idle for
  // QUIET_CYCLES cycles
  task automatic settle();
    int quiet;
    int waited;

    quiet  = 0;
    waited = 0;
    while (quiet < int'(QUIET_CYCLES)) begin
      step();
      waited++;
      if (iline.valid || itlb_req.valid || walk_busy || jobs.size() != 0 || fetch_valid) begin
        quiet = 0;
      end else begin
        quiet++;
      end
      if (waited > int'(QUIET_LIMIT)) begin
        $error("cycle %0d: %s does not settle (line %0b walk %0b jobs %0d packet %0b)", cycle,
               phase_name, iline.valid, itlb_req.valid, jobs.size(), fetch_valid);
        errors++;
        break;
      end
    end
  endtask

  // Demand fetch of [start, stop_at), ending in the fault at STOP_VA
  task automatic run_path(logic [63:0] start, logic [63:0] stop_at);
    int waited;

    fire_redirect(start, int'($urandom_range(0, 2)));
    plan_path(start, stop_at);
    for (logic [63:0] line = {start[63:6], 6'b0}; line < stop_at; line += 64'd64) begin
      model_demand_line(line);
    end
    waited = 0;
    while (!stop_seen && waited < int'(PATH_LIMIT)) begin
      step();
      waited++;
    end
    if (!stop_seen) begin
      $error("cycle %0d: %s: fetch of %h to %h did not reach its end (%0d packets left)", cycle,
             phase_name, start, stop_at, expected.size());
      errors++;
    end
  endtask

  // Demand fetch of a page that refuses fetch: the first packet faults
  task automatic run_fault(logic [63:0] start);
    int waited;

    fire_redirect(start, 0);
    plan_path(start, start + 64'd16);
    model_demand_line(start);
    waited = 0;
    while (!(expected.size() == 0 && expect_stopped) && waited < int'(PATH_LIMIT)) begin
      step();
      waited++;
    end
    if (expected.size() != 0) begin
      $error("cycle %0d: %s: fault at %h not delivered", cycle, phase_name, start);
      errors++;
    end
  endtask

  // A hint sent to a quiet IFU, checked against the model
  task automatic hint_case(string name, logic [63:0] va, fate_e want);
    line_t line;
    fate_e fate;

    begin_phase(name);
    fate = prefetch_fate(va, line);
    if (fate != want) begin
      $error("%s: plan error, the model gives fate %s for %h", name, fate.name(), va);
      errors++;
    end
    walk_forbidden = 1'b1;
    step();
    send_hint(va);
    if (fate == FATE_FETCH) begin
      expect_line(line);
      hints_fetched++;
    end else if (fate != FATE_CACHED) begin
      hints_dropped++;
    end
    settle();
    end_phase();
  endtask

  // Demand fetch of the last line of a page, whose next line is in the next page
  task automatic next_line_case(string name, logic [63:0] va, fate_e want);
    line_t        line;
    fate_e        fate;

    begin_phase(name);
    if (translated() && !itlb_model.exists(va[63:12]) && page_table.exists(va[63:12])) begin
      itlb_model[va[63:12]] = page_table[va[63:12]];
      itlb_asid[va[63:12]]  = gct_csr.satp_asid;
      fate = prefetch_fate(va + 64'd64, line);
      itlb_model.delete(va[63:12]);
    end else begin
      fate = prefetch_fate(va + 64'd64, line);
    end
    if (fate != want) begin
      $error("%s: plan error, the model gives fate %s for the next line", name, fate.name());
      errors++;
    end
    run_path(va, va + 64'd64);
    settle();
    end_phase();
  endtask


  // Redirect straight to STOP_VA, which faults without a line request
  task automatic run_stop(int kind);
    int waited;

    fire_redirect(STOP_VA, kind);
    ftq_plan.push_back(block_entry(STOP_VA, STOP_VA + 64'd32));
    waited = 0;
    while (!stop_seen && waited < int'(PATH_LIMIT)) begin
      step();
      waited++;
    end
    if (!stop_seen) begin
      $error("cycle %0d: %s: no fault at the stop address", cycle, phase_name);
      errors++;
    end
  endtask

  function automatic logic job_outstanding(line_t line);
    foreach (jobs[index]) begin
      if (jobs[index].line == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic wait_request(line_t line, int limit);
    int waited;

    waited = 0;
    while (!phase_seen.exists(line) && waited < limit) begin
      step();
      waited++;
    end
    if (!phase_seen.exists(line)) begin
      $error("cycle %0d: %s: line %h not requested within %0d cycles", cycle, phase_name,
             {line, 6'b0}, limit);
      errors++;
    end
  endtask

  function automatic line_t plan_fetch(string name, logic [63:0] va);
    line_t line;
    fate_e fate;

    fate = prefetch_fate(va, line);
    if (fate != FATE_FETCH) begin
      $error("%s: plan error, the model gives fate %s for %h", name, fate.name(), va);
      errors++;
    end
    return line;
  endfunction

  // A hint some cycles before a redirect. The redirect clears the pending
  // candidate, P1 and P2, and a hint in its own cycle, so a hint three or
  // fewer cycles ahead is dropped. One four or more cycles ahead has been
  // allocated and is installed.
  task automatic redirect_race_case(int distance, logic [63:0] va);
    line_t line;

    begin_phase($sformatf("redirect %0d cycles after a hint", distance));
    line           = plan_fetch(phase_name, va);
    walk_forbidden = 1'b1;
    step();
    send_hint(va);
    for (int index = 0; index < distance; index++) begin
      step();
    end
    if (distance <= 3) begin
      hints_dropped++;
    end else begin
      expect_line(line);
      hints_fetched++;
    end
    run_stop(distance % 3);
    settle();
    end_phase();
  endtask

  // A redirect to a line whose prefetch fill is outstanding: the demand
  // miss waits for the fill and asks for no line of its own
  task automatic redirect_in_fill_case(logic [63:0] va);
    line_t line;

    begin_phase("redirect to a line being prefetched");
    line        = plan_fetch(phase_name, va);
    hold_enable = 1'b1;
    hold_line   = line;
    hold_until  = 0;
    step();
    send_hint(va);
    expect_line(line);
    hints_fetched++;
    wait_request(line, 50);
    hold_until = cycle + 30;
    run_path(va, {va[63:6], 6'b0} + 64'd64);
    settle();
    end_phase();
  endtask

  // A demand miss while a prefetch fill is held still gets the other buffer
  // at once, and its next-line candidate waits for the prefetch fill to end
  task automatic demand_beside_prefetch_case(logic [63:0] hint_va, logic [63:0] demand_va);
    line_t line;

    begin_phase("demand miss beside a held prefetch fill");
    line        = plan_fetch(phase_name, hint_va);
    hold_enable = 1'b1;
    hold_line   = line;
    hold_until  = 0;
    step();
    send_hint(hint_va);
    expect_line(line);
    hints_fetched++;
    wait_request(line, 50);
    run_path(demand_va, {demand_va[63:6], 6'b0} + 64'd64);
    if (!hold_enable) begin
      $error("cycle %0d: %s: the prefetch fill was released early", cycle, phase_name);
      errors++;
    end
    hold_enable = 1'b0;
    settle();
    end_phase();
  endtask

  // A hint one or two cycles after the redirect of a demand path, to another
  // page. F2 sees the chunk no earlier than two cycles after the redirect,
  // and a hint outside the page of the last fetched chunk is translated only
  // once F0 waits for the fill, so the hint still waits when the demand miss
  // names its next line. The two wait side by side, the next line is probed
  // first, and the hint is requested once the next line's fill has ended.
  task automatic hint_under_miss_case(int distance, logic [63:0] demand_va, logic [63:0] hint_va);
    line_t line;

    begin_phase($sformatf("hint %0d cycles after the redirect of a demand miss", distance));
    line = plan_fetch(phase_name, hint_va);
    if (!itlb_model.exists(demand_va[63:12])) begin
      $error("%s: plan error, the demand page is not in the ITLB", phase_name);
      errors++;
    end
    fire_redirect(demand_va, 0);
    plan_path(demand_va, {demand_va[63:6], 6'b0} + 64'd64);
    model_demand_line(demand_va);
    for (int index = 0; index < distance; index++) begin
      step();
    end
    send_hint(hint_va);
    expect_line(line);
    hints_fetched++;
    while (!stop_seen && cycle < phase_start + int'(PATH_LIMIT)) begin
      step();
    end
    settle();
    end_phase();
  endtask

  // A prefetch fill with an error beat installs nothing. Its buffer keeps
  // the error until a redirect, and no other prefetch takes a buffer
  // meanwhile. The redirect of the next demand fetch clears the error, so
  // that fetch requests the line again and takes no fault.
  task automatic prefetch_error_case(logic [63:0] va, logic [63:0] second_va);
    line_t line;
    line_t second;

    begin_phase("prefetch fill with an error beat");
    line           = plan_fetch(phase_name, va);
    walk_forbidden = 1'b1;
    error_enable   = 1'b1;
    error_line     = line;
    step();
    send_hint(va);
    expect_line(line);
    hints_fetched++;
    settle();
    if (error_enable) begin
      $error("cycle %0d: %s: no fill to put the error on", cycle, phase_name);
      errors++;
      error_enable = 1'b0;
    end
    cached.delete(line);
    end_phase();

    begin_phase("hint while a prefetch buffer holds an error");
    second         = plan_fetch(phase_name, second_va);
    walk_forbidden = 1'b1;
    step();
    send_hint(second_va);
    hints_dropped++;
    settle();
    end_phase();

    begin_phase("demand fetch after a prefetch fill with an error");
    run_path(va, {va[63:6], 6'b0} + 64'd64);
    settle();
    end_phase();
  endtask

  // Cycles from the redirect of a one-line path to its line request
  task automatic demand_latency(logic [63:0] va, output int latency);
    line_t line;
    int    start;

    line = plan_fetch(phase_name, va);
    fire_redirect(va, 0);
    plan_path(va, {va[63:6], 6'b0} + 64'd64);
    model_demand_line(va);
    start = cycle;
    wait_request(line, 100);
    latency = cycle - start;
    while (!stop_seen && cycle < start + int'(PATH_LIMIT)) begin
      step();
    end
  endtask

  // A prefetch never delays a demand miss: the request of a demand miss
  // comes as soon with a prefetch fill out as without one
  task automatic demand_latency_case(logic [63:0] free_va, logic [63:0] busy_va,
                                     logic [63:0] hint_va);
    line_t line;
    int    free_latency;
    int    busy_latency;

    begin_phase("demand miss latency beside a prefetch fill");
    dcu_ready = 1'b1;
    demand_latency(free_va, free_latency);
    settle();
    line        = plan_fetch(phase_name, hint_va);
    hold_enable = 1'b1;
    hold_line   = line;
    hold_until  = 0;
    step();
    send_hint(hint_va);
    expect_line(line);
    hints_fetched++;
    wait_request(line, 50);
    demand_latency(busy_va, busy_latency);
    hold_enable   = 1'b0;
    dcu_ready     = 1'b0;
    if (busy_latency != free_latency) begin
      $error("cycle %0d: %s: demand request %0d cycles after the redirect with a prefetch fill out, %0d without",
             cycle, phase_name, busy_latency, free_latency);
      errors++;
    end
    $display("demand miss to request: %0d cycles, %0d with a prefetch fill out", free_latency,
             busy_latency);
    settle();
    end_phase();
  endtask

  // A second hint while a prefetch fill is outstanding waits in P2 and is
  // requested only once that fill has ended
  task automatic busy_case(logic [63:0] first_va, logic [63:0] second_va);
    line_t line;
    line_t second;

    begin_phase("hint while a prefetch is in flight");
    line           = plan_fetch(phase_name, first_va);
    second         = plan_fetch(phase_name, second_va);
    walk_forbidden = 1'b1;
    hold_enable    = 1'b1;
    hold_line      = line;
    hold_until     = 0;
    step();
    send_hint(first_va);
    expect_line(line);
    hints_fetched++;
    wait_request(line, 50);
    repeat (5) step();
    send_hint(second_va);
    expect_line(second);
    hints_fetched++;
    repeat (20) step();
    if (phase_seen.exists(second)) begin
      $error("cycle %0d: %s: line %h requested while the first prefetch fill was out", cycle,
             phase_name, {second, 6'b0});
      errors++;
    end
    hold_enable = 1'b0;
    settle();
    end_phase();
  endtask

  // A hint that reaches P2 while the next-line prefetch of a demand miss
  // holds the other buffer waits for that fill, and its line is requested
  // while the demand line is still outstanding
  task automatic hint_beside_demand_case(logic [63:0] va, logic [63:0] hint_va);
    line_t line;
    line_t next;
    line_t target;

    begin_phase("hint behind the next-line prefetch of an outstanding demand miss");
    line        = plan_fetch(phase_name, va);
    next        = plan_fetch(phase_name, va + 64'd64);
    target      = plan_fetch(phase_name, hint_va);
    hold_enable = 1'b1;
    hold_line   = line;
    hold_until  = 0;
    fire_redirect(va, 0);
    plan_path(va, {va[63:6], 6'b0} + 64'd64);
    model_demand_line(va);
    wait_request(line, 50);
    wait_request(next, 50);
    repeat (2) step();
    send_hint(hint_va);
    expect_line(target);
    hints_fetched++;
    wait_request(target, 100);
    if (!job_outstanding(line)) begin
      $error("cycle %0d: %s: the demand line %h was answered early", cycle, phase_name,
             {line, 6'b0});
      errors++;
    end
    hold_enable = 1'b0;
    while (!stop_seen && cycle < phase_start + int'(PATH_LIMIT)) begin
      step();
    end
    if (!stop_seen) begin
      $error("cycle %0d: %s: the demand fetch did not end", cycle, phase_name);
      errors++;
    end
    settle();
    end_phase();
  endtask

  // A hint while the IDU holds fetch, with F1 and F2 holding hits and both
  // miss buffers idle, is requested during the hold. The packets after the
  // hold check that F1 got its own row back.
  task automatic hint_under_hold_case(logic [63:0] va, logic [63:0] hint_va, int lines);
    line_t target;

    begin_phase("lines for a fetch hold");
    run_path(va, {va[63:6], 6'b0} + 64'(64 * lines));
    settle();
    end_phase();

    begin_phase("hint while the IDU holds fetch");
    target   = plan_fetch(phase_name, hint_va);
    idu_hold = 1'b1;
    fire_redirect(va, 0);
    plan_path(va, {va[63:6], 6'b0} + 64'(64 * lines));
    repeat (20) step();
    if (!(fetch_valid && u_dut.f1_valid_q && u_dut.f2_valid_q && jobs.size() == 0)) begin
      $error("cycle %0d: %s: fetch is not held with F1 and F2 full and the buffers idle", cycle,
             phase_name);
      errors++;
    end
    send_hint(hint_va);
    expect_line(target);
    hints_fetched++;
    wait_request(target, 60);
    if (packets_at_hold != packets) begin
      $error("cycle %0d: %s: a packet was taken during the hold", cycle, phase_name);
      errors++;
    end
    idu_hold = 1'b0;
    while (!stop_seen && cycle < phase_start + int'(PATH_LIMIT)) begin
      step();
    end
    if (!stop_seen) begin
      $error("cycle %0d: %s: fetch did not end after the hold", cycle, phase_name);
      errors++;
    end
    settle();
    end_phase();
  endtask

  // Hints after a decode redirect with stop, the other way fetch stops
  task automatic stop_redirect_case(logic [63:0] target, logic [63:0] va);
    line_t line;

    begin_phase("hint while stopped by a decode redirect");
    line = plan_fetch(phase_name, va);
    step();
    fire_redirect(target, 2);
    idu_redirect.stop = 1'b1;
    repeat (10) step();
    walk_forbidden = 1'b1;
    send_hint(va);
    expect_line(line);
    hints_fetched++;
    settle();
    end_phase();
    run_stop(0);
  endtask

  // A hint some cycles before an SFENCE.VMA that names an unmapped page: the
  // fence clears the candidate whatever it names. A candidate that reached P2
  // before the fence still sends its request but is not installed.
  task automatic sfence_pending_case(int distance, logic [63:0] va, logic by_asid);
    line_t line;

    begin_phase($sformatf("SFENCE.VMA %0s%0d cycles after a hint", by_asid ? "of another ASID " : "",
                          distance));
    line           = plan_fetch(phase_name, va);
    walk_forbidden = 1'b1;
    step();
    send_hint(va);
    for (int index = 0; index < distance; index++) begin
      step();
    end
    if (by_asid) begin
      send_sfence_asid(ASID + 16'd4);
    end else begin
      send_sfence(1'b1, page_va(31));
    end
    if (distance >= 4) begin
      expect_line(line);
      cached.delete(line);
      hints_fetched++;
    end else begin
      hints_dropped++;
    end
    settle();
    end_phase();
  endtask

  // SFENCE.VMA with a prefetch fill outstanding. The fill is killed whatever
  // the fence names, also when its last beat comes in the fence's cycle.
  typedef enum int {
    FENCE_OWN_PAGE,
    FENCE_OTHER_PAGE,
    FENCE_LAST_BEAT,
    FENCE_ON_REQUEST
  } sfence_form_e;

  task automatic sfence_fill_case(sfence_form_e form, logic [63:0] va);
    line_t line;
    int    waited;

    begin_phase($sformatf("SFENCE.VMA over a prefetch fill, %s", form.name()));
    line        = plan_fetch(phase_name, va);
    hold_enable = 1'b1;
    hold_line   = line;
    hold_until  = 0;
    step();
    send_hint(va);
    expect_line(line);
    hints_fetched++;
    if (form == FENCE_ON_REQUEST) begin
      // The request waits on the channel when the fence comes, and must
      // still be sent
      dcu_block = 1'b1;
      repeat (8) step();
      if (!(iline.valid && iline.line == line)) begin
        $error("cycle %0d: %s: no request for %h on the channel", cycle, phase_name, {line, 6'b0});
        errors++;
      end
      send_sfence(1'b1, va);
      hold_until = cycle + 10;
      step();
      dcu_block = 1'b0;
      wait_request(line, 50);
    end else begin
      wait_request(line, 50);
      repeat (3) step();
    end
    if (form == FENCE_ON_REQUEST) begin
    end else if (form == FENCE_LAST_BEAT) begin
      hold_enable = 1'b0;
      waited      = 0;
      step();
      while (!(iline_resp.valid && iline_resp.last) && waited < 100) begin
        step();
        waited++;
      end
      if (!iline_resp.last) begin
        $error("cycle %0d: %s: the last beat never came", cycle, phase_name);
        errors++;
      end
      send_sfence(1'b1, va);
    end else begin
      send_sfence(1'b1, (form == FENCE_OWN_PAGE) ? va : page_va(0));
      hold_until = cycle + 10;
    end
    cached.delete(line);
    settle();
    end_phase();

    // Page removed: a hint to it misses the ITLB and starts no walk
    if (form != FENCE_OTHER_PAGE && translated()) begin
      hint_case("hint to the page the fence removed", va + 64'd64, FATE_ITLB_MISS);
    end

    // The killed fill left no line: demand fetch misses and gets memory's bytes
    begin_phase($sformatf("demand after the SFENCE.VMA, %s", form.name()));
    run_path(va, {va[63:6], 6'b0} + 64'd64);
    settle();
    end_phase();
  endtask

  // A demand miss to the line of a killed prefetch fill while its beats are
  // still out. The miss waits for that fill, which installs nothing, and
  // then has to request the line itself. With FENCE.I the line is also
  // rewritten, so bytes from the killed fill show as stale.
  task automatic demand_over_killed_fill_case(logic use_fence_i, logic [63:0] va);
    line_t line;
    int    waited;

    begin_phase(use_fence_i ? "FENCE.I kills a prefetch, then demand fetch of its line"
                            : "SFENCE.VMA kills a prefetch, then demand fetch of its line");
    line        = plan_fetch(phase_name, va);
    hold_enable = 1'b1;
    hold_line   = line;
    hold_until  = 0;
    step();
    send_hint(va);
    expect_line(line);
    hints_fetched++;
    wait_request(line, 50);
    step();
    if (use_fence_i) begin
      fence_i         = 1'b1;
      sq_empty        = 1'b0;
      fence_seen_done = 1'b0;
      repeat (4) step();
      line_version[line] = line_version.exists(line) ? line_version[line] + 1 : 1;
      sq_empty = 1'b1;
      waited   = 0;
      while (!fence_seen_done && waited < 400) begin
        step();
        waited++;
      end
      if (!fence_seen_done) begin
        $error("cycle %0d: %s: FENCE.I not done with a killed prefetch held", cycle, phase_name);
        errors++;
      end
      step();
      fence_i = 1'b0;
      cached.delete();
    end else begin
      send_sfence(1'b1, va);
      cached.delete(line);
    end
    end_phase();

    begin_phase({phase_name, ", demand"});
    hold_until = cycle + 40;
    run_path(va, {va[63:6], 6'b0} + 64'd64);
    settle();
    end_phase();
  endtask

  // A demand fill and its next line's prefetch fill both held when a fence
  // comes. SFENCE.VMA kills only the prefetch, so the demand line is
  // installed and the next line is not. FENCE.I must wait for the demand
  // fill, which installs, and not for the prefetch.
  task automatic fence_beside_demand_case(logic use_fence_i, logic [63:0] va);
    line_t line;
    line_t next;
    int    waited;

    begin_phase(use_fence_i ? "FENCE.I with a demand fill and a prefetch fill out"
                            : "SFENCE.VMA with a demand fill and a prefetch fill out");
    line        = plan_fetch(phase_name, va);
    next        = plan_fetch(phase_name, va + 64'd64);
    hold_enable = 1'b1;
    hold_line   = line;
    hold_until  = 0;
    hold_second = next;
    fire_redirect(va, 1);
    plan_path(va, {va[63:6], 6'b0} + 64'd64);
    model_demand_line(va);
    wait_request(line, 50);
    wait_request(next, 50);
    run_stop(0);
    if (use_fence_i) begin
      step();
      fence_i         = 1'b1;
      sq_empty        = 1'b1;
      fence_seen_done = 1'b0;
      repeat (60) begin
        step();
        if (fence_seen_done) begin
          $error("cycle %0d: %s: FENCE.I done while a demand fill is out", cycle, phase_name);
          errors++;
          break;
        end
      end
      hold_enable = 1'b0;
      waited      = 0;
      while (!fence_seen_done && waited < 400) begin
        step();
        waited++;
      end
      if (!fence_seen_done) begin
        $error("cycle %0d: %s: FENCE.I not done", cycle, phase_name);
        errors++;
      end
      step();
      fence_i = 1'b0;
      cached.delete();
      run_stop(0);
    end else begin
      step();
      send_sfence(1'b1, page_va(31));
      cached.delete(next);
      hold_until = cycle + 10;
    end
    settle();
    end_phase();
    hold_second = '0;

    begin_phase({phase_name, ", demand after"});
    run_path(va, {va[63:6], 6'b0} + 64'd128);
    settle();
    end_phase();
  endtask

  // SFENCE.VMA while a demand miss waits for the prefetch fill of its line:
  // the fill is killed and the demand miss requests the line itself. A
  // killed fill keeps no error, so an error beat on it must not fault the
  // waiting chunk.
  task automatic sfence_under_waiting_demand_case(logic [63:0] va, logic with_error);
    line_t line;

    begin_phase(with_error ? "SFENCE.VMA while a demand miss waits for a prefetch fill with an error"
                           : "SFENCE.VMA while a demand miss waits for a prefetch fill");
    line         = plan_fetch(phase_name, va);
    error_enable = with_error;
    error_line   = line;
    hold_enable  = 1'b1;
    hold_line   = line;
    hold_until  = 0;
    step();
    send_hint(va);
    expect_line(line);
    hints_fetched++;
    wait_request(line, 50);
    fire_redirect(va, 0);
    plan_path(va, {va[63:6], 6'b0} + 64'd64);
    repeat (10) step();
    send_sfence(1'b1, page_va(31));
    cached.delete(line);
    model_demand_line(va);
    hold_until = cycle + 10;
    while (!stop_seen && cycle < phase_start + int'(PATH_LIMIT)) begin
      step();
    end
    if (!stop_seen) begin
      $error("cycle %0d: %s: the demand fetch did not end", cycle, phase_name);
      errors++;
    end
    settle();
    end_phase();
  endtask

  // A demand miss waiting for a prefetch fill that ends with an error beat
  // takes the error as the faulting chunk, and the line is not installed
  task automatic error_under_waiting_demand_case(logic [63:0] va);
    line_t line;

    begin_phase("demand miss waits for a prefetch fill with an error");
    line         = plan_fetch(phase_name, va);
    error_enable = 1'b1;
    error_line   = line;
    hold_enable  = 1'b1;
    hold_line    = line;
    hold_until   = 0;
    step();
    send_hint(va);
    expect_line(line);
    hints_fetched++;
    wait_request(line, 50);
    error_chunk_line  = line;
    error_chunk_armed = 1'b1;
    fire_redirect(va, 0);
    plan_path(va, {va[63:6], 6'b0} + 64'd64);
    repeat (10) step();
    hold_until = cycle + 2;
    while (!(expect_stopped && expected.size() == 0) && cycle < phase_start + int'(PATH_LIMIT)) begin
      step();
    end
    if (expected.size() != 0 || error_chunk_armed) begin
      $error("cycle %0d: %s: the fault of the error line was not delivered", cycle, phase_name);
      errors++;
    end
    error_chunk_armed = 1'b0;
    cached.delete(line);
    settle();
    end_phase();

    begin_phase("demand fetch after the fill error");
    run_path(va, {va[63:6], 6'b0} + 64'd64);
    settle();
    end_phase();
  endtask

  // FENCE.I with a prefetch fill outstanding. The line is rewritten while
  // the SQ drains, so a fill installed from the old read shows as stale
  // bytes and a missing request on the demand fetch after the fence.
  task automatic fence_i_case(string name, logic [63:0] va, int release_after,
                              logic [63:0] late_va);
    line_t line;
    int    waited;

    begin_phase(name);
    line        = plan_fetch(phase_name, va);
    hold_enable = 1'b1;
    hold_line   = line;
    hold_until  = 0;
    step();
    send_hint(va);
    expect_line(line);
    hints_fetched++;
    wait_request(line, 50);

    step();
    fence_i          = 1'b1;
    sq_empty         = 1'b0;
    fence_started_at = cycle;
    fence_seen_done  = 1'b0;
    if (release_after >= 0) begin
      hold_until = cycle + release_after;
    end
    repeat (2) step();
    send_hint(late_va);
    hints_dropped++;
    repeat (4) step();
    line_version[line] = line_version.exists(line) ? line_version[line] + 1 : 1;
    sq_empty = 1'b1;

    // A killed prefetch does not hold the fence back
    waited = 0;
    while (!fence_seen_done && waited < 400) begin
      step();
      waited++;
    end
    if (!fence_seen_done) begin
      $error("cycle %0d: %s: FENCE.I not done %0d cycles after the SQ drained (prefetch fill %s)",
             cycle, phase_name, waited, hold_enable ? "held" : "released");
      errors++;
    end
    step();
    fence_i = 1'b0;
    cached.delete();
    if (hold_enable) begin
      hold_until = cycle + 5;
    end
    run_stop(0);
    settle();
    end_phase();

    begin_phase({name, ", demand after"});
    run_path(va, {va[63:6], 6'b0} + 64'd64);
    settle();
    end_phase();
  endtask

  // ==========================================================================
  // RANDOM TRAFFIC
  // ==========================================================================
  // Demand fetch, hints to every kind of page, redirects, FENCE.I with
  // rewritten lines and SFENCE.VMA with remapped pages, all mixed. The
  // monitors and the packet check stay on. The exact set of lines is not
  // predicted here, because a hint's fate depends on the cycle it arrives.

  // Move a page to the next spare frame. The SFENCE.VMA that follows in the
  // same cycle removes the old translation, so from three cycles later no
  // new line request may name the old frame unless another page maps it.
  task automatic move_page(int page);
    frame_t old;
    frame_t frame;
    logic   shared;

    old         = page_table[vpn_t'(page_va(page) >> 12)].frame;
    spare_frame = (spare_frame + 2) % 16;
    frame       = frame_t'((48'h8070_0000 >> 12) + spare_frame);
    map_page(page, {frame, 12'h000}, 1'b1, 1'b0);
    retired_at.delete(frame);
    shared = 1'b0;
    foreach (page_table[vpn]) begin
      if (page_table[vpn].frame == old) begin
        shared = 1'b1;
      end
    end
    if (!shared) begin
      retired_at[old] = cycle + 3;
    end
    random_remaps++;
  endtask

  function automatic logic [63:0] random_hint_va();
    int choice;

    if (hint_page >= 0 && $urandom_range(0, 1) == 0) begin
      return page_va(hint_page) + 64'($urandom_range(0, 4095));
    end
    choice = int'($urandom_range(0, 19));
    if (choice == 0) begin
      return 64'h0000_0080_0000_0000 + 64'($urandom_range(0, 4095));
    end else if (choice == 1) begin
      return 64'h4000_0000 + 64'($urandom_range(0, 4095));
    end
    return page_va(int'($urandom_range(0, 23))) + 64'($urandom_range(0, 4095));
  endfunction

  // Virtual page that maps a frame with execute, for a refetch
  function automatic logic find_frame_va(frame_t frame, output logic [63:0] va);
    va = '0;
    foreach (page_table[vpn]) begin
      if (page_table[vpn].frame == frame && page_allows(page_table[vpn])
          && (!itlb_model.exists(vpn) || itlb_model[vpn] == page_table[vpn])) begin
        va = {vpn, 12'h000};
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int random_exec_page();
    int pages[6] = '{0, 1, 20, 21, 22, 23};

    return pages[$urandom_range(0, 5)];
  endfunction

  task automatic random_phase(int iterations);
    int          choice;
    int          page;
    logic [63:0] start;
    logic [63:0] stop_at;
    int          waited;
    int          cut_at;
    line_t       line;
    logic [PADDR_W-1:0] pa;
    exc_cause_e  cause;

    begin_phase("random traffic");
    for (int iteration = 0; iteration < iterations; iteration++) begin
      choice = int'($urandom_range(0, 99));
      if (choice < 60) begin
        // Demand fetch of one or two lines, now and then cut short, with
        // half of the hints in the same page. One fetch in eight goes to a
        // page or line that refuses fetch and faults at once.
        page  = random_exec_page();
        start = page_va(page) + 64'($urandom_range(0, 62) * 64);
        if ($urandom_range(0, 7) == 0) begin
          page  = (int'($urandom_range(0, 2)) == 0) ? 3 : ((int'($urandom_range(0, 1)) == 0) ? 4 : 5);
          start = page_va(page) + 64'($urandom_range(32, 62) * 64);
          random_fault_paths++;
        end
        start        = start + 64'($urandom_range(0, 15) * 4);
        stop_at      = {start[63:6], 6'b0} + 64'(64 * $urandom_range(1, 2));
        hint_page    = page;
        random_hints = 1'b1;
        fire_redirect(start, int'($urandom_range(0, 2)));
        plan_path(start, stop_at);
        random_paths++;
        cut_at = ($urandom_range(0, 9) == 0) ? int'($urandom_range(1, 30)) : -1;
        waited = 0;
        while (!(stop_seen || (expect_stopped && expected.size() == 0)) && waited < int'(PATH_LIMIT)) begin
          step();
          waited++;
          if (waited == cut_at) begin
            break;
          end
        end
        if (waited != cut_at && !(stop_seen || (expect_stopped && expected.size() == 0))) begin
          $error("cycle %0d: random fetch of %h to %h did not reach its end", cycle, start, stop_at);
          errors++;
        end
        random_hints = 1'b0;
        hint_page    = -1;

        // A cut fetch sometimes ends with SFENCE.VMA and the refetch after
        // it in one cycle, as after the instruction
        if (waited == cut_at && $urandom_range(0, 1) == 0) begin
          page = 20 + int'($urandom_range(0, 3));
          if ($urandom_range(0, 1) == 0) begin
            move_page(page);
          end
          send_sfence(1'b1, page_va(page) + 64'($urandom_range(0, 4095)));
          random_sfences++;
        end
        run_stop(int'($urandom_range(0, 2)));
      end else if (choice < 75) begin
        // Hints to a stopped IFU
        for (int index = 0; index < 10; index++) begin
          step();
          send_hint(random_hint_va());
          repeat ($urandom_range(0, 8)) step();
        end
      end else if (choice < 87) begin
        // FENCE.I: lines of the executable pages are rewritten while the SQ drains
        step();
        send_hint(random_hint_va());
        repeat ($urandom_range(0, 6)) step();
        fence_i          = 1'b1;
        sq_empty         = 1'b0;
        fence_seen_done  = 1'b0;
        random_fences++;
        repeat ($urandom_range(1, 10)) begin
          step();
          if ($urandom_range(0, 1) == 0) begin
            send_hint(random_hint_va());
          end
        end
        // Every line with a fill out is rewritten too, and fetched again below
        refetch_lines.delete();
        foreach (jobs[index]) begin
          refetch_lines.push_back(jobs[index].line);
          line_version[jobs[index].line] = line_version.exists(jobs[index].line)
                                           ? line_version[jobs[index].line] + 1 : 1;
        end
        for (int index = 0; index < 8; index++) begin
          void'(demand_translate(page_va(random_exec_page()) + 64'($urandom_range(0, 63) * 64), pa,
                                 cause));
          line = pa[PADDR_W-1:LINE_OFF_W];
          line_version[line] = line_version.exists(line) ? line_version[line] + 1 : 1;
        end
        sq_empty = 1'b1;
        waited   = 0;
        while (!fence_seen_done && waited < 600) begin
          step();
          waited++;
        end
        if (!fence_seen_done) begin
          $error("cycle %0d: random FENCE.I not done", cycle);
          errors++;
        end
        step();
        fence_i = 1'b0;
        run_stop(0);
        foreach (refetch_lines[index]) begin
          if (find_frame_va(refetch_lines[index][PADDR_W-1:12], start)) begin
            start = start + 64'({refetch_lines[index][11:6], 6'b0});
            fire_redirect(start, 0);
            plan_path(start, start + 64'd64);
            waited = 0;
            while (!stop_seen && waited < int'(PATH_LIMIT)) begin
              step();
              waited++;
            end
            refetches++;
            run_stop(0);
          end
        end
      end else begin
        // SFENCE.VMA, sometimes after moving a page to a spare frame
        step();
        send_hint(random_hint_va());
        repeat ($urandom_range(0, 6)) step();
        page = 20 + int'($urandom_range(0, 3));
        if ($urandom_range(0, 1) == 0) begin
          move_page(page);
        end
        if ($urandom_range(0, 3) == 0) begin
          send_sfence(1'b0, '0);
        end else begin
          send_sfence(1'b1, page_va(page) + 64'($urandom_range(0, 4095)));
        end
        random_sfences++;

        // The refetch after SFENCE.VMA comes two or more cycles later, as
        // in the core. A redirect in the fence's own cycle would still be
        // translated by the entry the fence removes.
        repeat ($urandom_range(2, 20)) step();
      end
    end
    settle();
  endtask

  // ==========================================================================
  // MONITORS
  // ==========================================================================
  logic iline_waiting;
  int   fence_i_cycles;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      // FTQ
      if (ftq_valid && ftq_ready && ftq_plan.size() != 0) begin
        expect_entry(ftq_plan[0]);
        void'(ftq_plan.pop_front());
      end

      // Packets
      if (fetch_valid && fetch_ready) begin
        check_packet(fetch);
      end

      // Walker port: a hint or a next line never starts a walk
      if (itlb_req.valid) begin
        if (walk_forbidden && !walk_forbidden_seen) begin
          walk_forbidden_seen = 1'b1;
          $error("cycle %0d: %s: walk requested for %h while fetch is stopped", cycle, phase_name,
                 itlb_req.vaddr);
          errors++;
        end
        if (no_walk.exists(itlb_req.vaddr[63:12]) && !walk_reported.exists(itlb_req.vaddr[63:12])) begin
          walk_reported[itlb_req.vaddr[63:12]] = 1'b1;
          $error("cycle %0d: %s: walk requested for %h, a page that only prefetch reaches", cycle,
                 phase_name, itlb_req.vaddr);
          errors++;
          walks_refused++;
        end
        if (!walk_busy && !itlb_fill.valid) begin
          walk_busy = 1'b1;
          walk_va   = itlb_req.vaddr;
          walk_due  = cycle + int'(WALK_LATENCY);
          walks++;
        end
      end

      // Line channel: no request may name a refused line
      if (iline.valid && line_refused(iline.line) && !read_reported.exists(iline.line)) begin
        read_reported[iline.line] = 1'b1;
        $error("cycle %0d: %s: line request %h, a line that fetch may not read", cycle, phase_name,
               {iline.line, 6'b0});
        errors++;
      end
      // A request allocated before the fence may still wait on the channel
      if (iline.valid && !iline_waiting && fence_i && fence_i_cycles >= 1) begin
        $error("cycle %0d: line request %h raised while FENCE.I is in progress", cycle,
               {iline.line, 6'b0});
        errors++;
      end
      if (iline.valid && !iline_waiting && retired_at.exists(iline.line[PADDR_W-1:12])
          && cycle >= retired_at[iline.line[PADDR_W-1:12]]) begin
        $error("cycle %0d: line request %h names a frame that a fence unmapped at cycle %0d", cycle,
               {iline.line, 6'b0}, retired_at[iline.line[PADDR_W-1:12]] - 3);
        errors++;
      end
      iline_waiting = iline.valid && !iline_ready;

      if (iline.valid && iline_ready) begin
        if (outstanding[iline.buf_id]) begin
          $error("cycle %0d: second request on miss buffer %0d", cycle, iline.buf_id);
          errors++;
        end
        outstanding[iline.buf_id] = 1'b1;
        line_requests++;
        phase_seen[iline.line] = phase_seen.exists(iline.line) ? phase_seen[iline.line] + 1 : 1;
        jobs.push_back('{buf_id: iline.buf_id, line: iline.line,
                         ready_at: cycle + int'($urandom_range(12, 20)), data: line_data(iline.line),
                         requested_at: cycle});
      end

      fence_i_cycles <= fence_i ? fence_i_cycles + 1 : 0;
      if (fence_i_done) begin
        fence_seen_done = 1'b1;
      end
    end
  end

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  task automatic reset_bench();
    errors          = 0;
    cycle           = 0;
    packets         = 0;
    fault_packets   = 0;
    line_requests   = 0;
    hints_sent      = 0;
    hints_dropped   = 0;
    hints_fetched   = 0;
    next_lines_fetched = 0;
    next_lines_dropped = 0;
    phases          = 0;
    walks           = 0;
    walks_refused   = 0;
    serial          = '0;
    walk_busy       = 1'b0;
    job_active      = -1;
    beat            = 0;
    hold_enable     = 1'b0;
    hold_line       = '0;
    hold_until      = 0;
    hold_second     = '0;
    walk_forbidden  = 1'b0;
    dcu_block       = 1'b0;
    dcu_ready       = 1'b0;
    idu_hold        = 1'b0;
    packets_at_hold = 0;
    error_enable    = 1'b0;
    error_line      = '0;
    error_chunk_armed = 1'b0;
    error_chunk_line  = '0;
    random_hints    = 1'b0;
    random_paths    = 0;
    random_fences   = 0;
    random_sfences  = 0;
    random_remaps   = 0;
    spare_frame     = 0;
    hint_page       = -1;
    random_fault_paths = 0;
    refetches       = 0;
    outstanding     = '0;
    expect_stopped  = 1'b0;
    stop_seen       = 1'b0;
    fence_i_cycles  = 0;
    iline_waiting   = 1'b0;
    fence_seen_done = 1'b0;
    phase_name      = "reset";

    gct_csr           = '0;
    gct_csr.priv      = PRIV_S;
    gct_csr.satp_mode = SATP_MODE_SV39;
    gct_csr.satp_asid = ASID;
    gct_flush         = '0;
    fxu_redirect      = '0;
    idu_redirect      = '0;
    ftq               = '0;
    ftq_valid         = 1'b0;
    prefetch          = '0;
    fetch_ready       = 1'b1;
    itlb_fill         = '0;
    sfence            = '0;
    iline_ready       = 1'b1;
    iline_resp        = '0;
    fence_i           = 1'b0;
    sq_empty          = 1'b1;
  endtask

  task automatic build_pages();
    // Home and hint pages
    map_page(0, 48'h8010_0000, 1'b1, 1'b0);
    map_page(1, 48'h8030_1000, 1'b1, 1'b0);
    map_page(2, 48'h8030_2000, 1'b1, 1'b0);  // never fetched, so never in the ITLB
    map_page(3, 48'h8030_3000, 1'b0, 1'b0);  // no execute
    map_page(4, 48'h8030_4000, 1'b1, 1'b1);  // user page
    map_page(5, 48'h8040_5000, 1'b1, 1'b0);  // upper half refused by PMP
    no_walk[vpn_t'(page_va(2) >> 12)] = 1'b1;
    no_read[frame_t'(48'h8030_2000 >> 12)] = 1'b1;
    no_read[frame_t'(48'h8030_3000 >> 12)] = 1'b1;
    no_read[frame_t'(48'h8030_4000 >> 12)] = 1'b1;

    // Pairs of pages for the next line across a page boundary. The frame
    // after each first page is never mapped, so that a next line taken from
    // the physical address instead of the next page shows on the bus.
    map_page(6, 48'h8031_0000, 1'b1, 1'b0);
    map_page(7, 48'h8035_7000, 1'b1, 1'b0);  // executable, in the ITLB
    map_page(8, 48'h8031_3000, 1'b1, 1'b0);  // page 9 not mapped
    map_page(10, 48'h8031_6000, 1'b1, 1'b0);
    map_page(11, 48'h8035_b000, 1'b0, 1'b0);  // no execute, in the ITLB
    map_page(12, 48'h8031_9000, 1'b1, 1'b0);
    map_page(13, 48'h8035_d000, 1'b1, 1'b0);  // executable, never in the ITLB
    map_page(14, 48'h8031_c000, 1'b1, 1'b0);
    map_page(15, 48'h8035_f000, 1'b1, 1'b1);  // user page, in the ITLB
    map_page(16, 48'h8031_f000, 1'b1, 1'b0);
    map_page(17, 48'h8040_1000, 1'b1, 1'b0);  // lower half refused by PMP
    no_walk[vpn_t'(page_va(9) >> 12)]  = 1'b1;
    no_walk[vpn_t'(page_va(13) >> 12)] = 1'b1;
    foreach (page_table[vpn]) begin
      no_read[page_table[vpn].frame + frame_t'(1)] = 1'b1;
    end
    no_read[frame_t'(48'h8035_b000 >> 12)] = 1'b1;
    no_read[frame_t'(48'h8035_d000 >> 12)] = 1'b1;
    no_read[frame_t'(48'h8035_f000 >> 12)] = 1'b1;

    // One 2 MiB page
    for (int index = 0; index < 512; index++) begin
      page_table[vpn_t'(SUPER_VA >> 12) + vpn_t'(index)] =
          '{frame: frame_t'(SUPER_PA >> 12) + frame_t'(index), x: 1'b1, u: 1'b0};
      super_vpn[vpn_t'(SUPER_VA >> 12) + vpn_t'(index)] = 1'b1;
    end
  endtask

  initial begin
    reset_bench();
    build_pages();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Tag walk after reset
    repeat (200) step();

    // WARM-UP
    // Lines that put the pages of the later cases into the ITLB
    begin_phase("warm-up");
    run_path(page_va(0) + 64'h100, page_va(0) + 64'h140);
    run_path(page_va(1) + 64'h000, page_va(1) + 64'h040);
    run_path(page_va(5) + 64'h000, page_va(5) + 64'h040);
    run_path(page_va(7) + 64'h800, page_va(7) + 64'h840);
    run_path(page_va(17) + 64'h800, page_va(17) + 64'h840);
    settle();
    end_phase();
    begin_phase("faulting pages into the ITLB");
    run_fault(page_va(3) + 64'h100);
    run_fault(page_va(4) + 64'h100);
    run_fault(page_va(11) + 64'h100);
    run_fault(page_va(15) + 64'h100);
    settle();
    end_phase();

    // PMP applies to every physical access, so demand fetch reads no refused line
    begin_phase("demand fetch of a PMP-refused line");
    run_fault(page_va(5) + 64'h900);
    settle();
    end_phase();

    // HINTS
    hint_case("hint, ITLB hit", page_va(1) + 64'h404, FATE_FETCH);
    hint_case("hint, ITLB hit, cached line", page_va(1) + 64'h010, FATE_CACHED);
    hint_case("hint, ITLB miss", page_va(2) + 64'h100, FATE_ITLB_MISS);
    hint_case("hint, page without execute", page_va(3) + 64'h200, FATE_PAGE);
    hint_case("hint, user page from S mode", page_va(4) + 64'h200, FATE_PAGE);
    hint_case("hint, refused by PMP", page_va(5) + 64'h900, FATE_PMP);
    hint_case("hint, not canonical", 64'h0000_0080_0000_1000, FATE_RANGE);
    hint_case("hint, unmapped page", page_va(9) + 64'h040, FATE_ITLB_MISS);
    hint_case("hint, second line of the hit page", page_va(1) + 64'h7c0, FATE_FETCH);

    // NEXT LINE
    begin_phase("next line in the same page");
    run_path(page_va(0) + 64'h400, page_va(0) + 64'h440);
    settle();
    end_phase();
    next_line_case("next line, next page executable", page_va(6) + 64'hfc0, FATE_FETCH);
    next_line_case("next line, next page not mapped", page_va(8) + 64'hfc0, FATE_ITLB_MISS);
    next_line_case("next line, next page without execute", page_va(10) + 64'hfc0, FATE_PAGE);
    next_line_case("next line, next page not in the ITLB", page_va(12) + 64'hfc0, FATE_ITLB_MISS);
    next_line_case("next line, next page a user page", page_va(14) + 64'hfc0, FATE_PAGE);
    next_line_case("next line, next page refused by PMP", page_va(16) + 64'hfc0, FATE_PMP);

    // The walk of an unmapped page leaves a fault in the ITLB
    begin_phase("unmapped page into the ITLB fault record");
    run_fault(page_va(18) + 64'h100);
    settle();
    end_phase();
    hint_case("hint, page with a walk fault", page_va(18) + 64'h200, FATE_ITLB_MISS);

    // Entries of ASID 5 do not serve ASID 6
    gct_csr.satp_asid = ASID + 16'd1;
    begin_phase("switch to another ASID");
    run_stop(0);
    settle();
    end_phase();
    hint_case("hint, entry of another ASID", page_va(1) + 64'h480, FATE_ITLB_MISS);
    gct_csr.satp_asid = ASID;
    begin_phase("switch back to the first ASID");
    run_stop(0);
    settle();
    end_phase();
    hint_case("hint, entry of the same ASID", page_va(1) + 64'h4c0, FATE_FETCH);

    // 2 MIB PAGE
    begin_phase("2 MiB page into the ITLB");
    run_path(SUPER_VA + 64'h800, SUPER_VA + 64'h840);
    settle();
    end_phase();
    hint_case("hint, another 4 KiB of the 2 MiB page", SUPER_VA + 64'h3_4400, FATE_FETCH);
    next_line_case("next line, across 4 KiB inside the 2 MiB page", SUPER_VA + 64'h1_0fc0,
                   FATE_FETCH);
    begin_phase("SFENCE.VMA of one address of the 2 MiB page");
    step();
    send_sfence(1'b1, SUPER_VA + 64'h5_0000);
    settle();
    end_phase();
    hint_case("hint, 2 MiB page after its fence", SUPER_VA + 64'h2000, FATE_ITLB_MISS);

    // RACE WITH A REDIRECT
    redirect_race_case(0, page_va(1) + 64'h100);
    redirect_race_case(1, page_va(1) + 64'h200);
    redirect_race_case(2, page_va(1) + 64'h300);
    redirect_race_case(3, page_va(1) + 64'h500);
    redirect_race_case(4, page_va(1) + 64'h600);
    redirect_race_case(6, page_va(1) + 64'h900);
    begin_phase("demand after the redirect races");
    for (int offset = 'h100; offset <= 'h900; offset += 'h100) begin
      if (offset != 'h400 && offset != 'h700 && offset != 'h800) begin
        run_path(page_va(1) + 64'(offset), page_va(1) + 64'(offset) + 64'd64);
      end
    end
    settle();
    end_phase();
    redirect_in_fill_case(page_va(1) + 64'ha00);
    busy_case(page_va(0) + 64'h800, page_va(0) + 64'h900);
    hint_under_miss_case(1, page_va(0) + 64'h200, page_va(1) + 64'h780);
    hint_under_miss_case(2, page_va(0) + 64'h300, page_va(1) + 64'h3c0);
    prefetch_error_case(page_va(0) + 64'h680, page_va(0) + 64'h740);
    demand_beside_prefetch_case(page_va(0) + 64'hc00, page_va(0) + 64'hd00);
    demand_latency_case(page_va(1) + 64'h740, page_va(1) + 64'h800, page_va(0) + 64'h700);
    stop_redirect_case(page_va(0) + 64'h100, page_va(0) + 64'ha00);

    // RACE WITH SFENCE.VMA
    sfence_pending_case(1, page_va(0) + 64'hb00, 1'b0);
    sfence_pending_case(2, page_va(0) + 64'hb00, 1'b0);
    sfence_pending_case(3, page_va(0) + 64'hb00, 1'b0);
    sfence_pending_case(2, page_va(0) + 64'hb00, 1'b1);
    sfence_pending_case(4, page_va(0) + 64'hb00, 1'b0);
    sfence_fill_case(FENCE_OWN_PAGE, page_va(1) + 64'hc00);
    sfence_fill_case(FENCE_OTHER_PAGE, page_va(1) + 64'hd00);
    sfence_fill_case(FENCE_LAST_BEAT, page_va(1) + 64'he00);
    sfence_fill_case(FENCE_ON_REQUEST, page_va(1) + 64'h880);
    demand_over_killed_fill_case(1'b0, page_va(1) + 64'h700);
    begin_phase("home page back into the ITLB");
    run_path(page_va(0) + 64'h100, page_va(0) + 64'h140);
    settle();
    end_phase();
    fence_beside_demand_case(1'b0, page_va(0) + 64'he00);
    sfence_under_waiting_demand_case(page_va(0) + 64'hf00, 1'b0);
    sfence_under_waiting_demand_case(page_va(0) + 64'h980, 1'b1);
    error_under_waiting_demand_case(page_va(0) + 64'hc80);

    // RACE WITH FENCE.I
    fence_i_case("FENCE.I over a prefetch fill held past the fence", page_va(1) + 64'hb00, -1,
                 page_va(1) + 64'hf00);
    fence_i_case("FENCE.I over a prefetch fill that ends during the fence", page_va(1) + 64'hf00,
                 12, page_va(1) + 64'hb00);
    demand_over_killed_fill_case(1'b1, page_va(1) + 64'hb00);
    fence_beside_demand_case(1'b1, page_va(0) + 64'h500);

    // USER MODE
    gct_csr.priv = PRIV_U;
    no_read.delete(frame_t'(48'h8035_f000 >> 12));
    begin_phase("switch to U mode");
    run_stop(0);
    settle();
    end_phase();
    hint_case("hint in U mode, user page", page_va(15) + 64'h300, FATE_FETCH);
    hint_case("hint in U mode, supervisor page", page_va(1) + 64'h880, FATE_PAGE);

    // WITHOUT TRANSLATION
    gct_csr.priv = PRIV_M;
    begin_phase("switch to M mode");
    run_stop(0);
    settle();
    end_phase();
    hint_case("hint without translation", 64'h8050_0400, FATE_FETCH);
    hint_case("hint without translation, I/O region", 64'h4000_0100, FATE_RANGE);
    hint_case("hint without translation, above the physical range", 64'h0001_0000_8050_0800,
              FATE_RANGE);
    hint_case("hint without translation, refused by PMP", 64'h8040_1200, FATE_PMP);
    begin_phase("demand fetch of a PMP-refused line without translation");
    run_fault(64'h8040_1300);
    settle();
    end_phase();
    next_line_case("next line without translation, across 4 KiB", 64'h8050_0fc0, FATE_FETCH);
    next_line_case("next line without translation, into a PMP region", 64'h8040_0fc0, FATE_PMP);
    sfence_fill_case(FENCE_OTHER_PAGE, 64'h8050_0c00);
    sfence_fill_case(FENCE_LAST_BEAT, 64'h8050_0d00);
    fence_i_case("FENCE.I over a prefetch fill without translation", 64'h8050_0e00, -1,
                 64'h8050_0f00);
    hint_beside_demand_case(64'h8070_0000, 64'h8070_1000);
    hint_under_hold_case(64'h8070_2000, 64'h8070_3000, 4);

    // RANDOM TRAFFIC
    gct_csr.priv = PRIV_S;
    no_read[frame_t'(48'h8035_f000 >> 12)] = 1'b1;
    begin_phase("switch to S mode");
    run_stop(0);
    settle();
    end_phase();
    map_page(20, 48'h8060_4000, 1'b1, 1'b0);
    map_page(21, 48'h8060_1000, 1'b1, 1'b0);
    map_page(22, 48'h8060_7000, 1'b1, 1'b0);
    map_page(23, 48'h8060_2000, 1'b1, 1'b0);
    random_phase(RANDOM_ITERATIONS);
    $display("random traffic: %0d fetches (%0d to refused pages), %0d FENCE.I (%0d lines with a fill out fetched again), %0d SFENCE.VMA (%0d page moves)",
             random_paths, random_fault_paths, random_fences, refetches, random_sfences,
             random_remaps);

    // SUMMARY
    $display("cycles %0d, phases %0d, packets %0d (faults %0d), line requests %0d, walks %0d", cycle,
             phases, packets, fault_packets, line_requests, walks);
    $display("hints %0d, in the directed cases %0d requested and %0d dropped", hints_sent,
             hints_fetched, hints_dropped);
    $display("next lines in the directed cases: %0d requested, %0d dropped", next_lines_fetched,
             next_lines_dropped);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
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

// Taken BTB entries whose branch length or kind no longer matches the instruction at a chunk's last halfword.
module tb_ifu_btb_length;

  import enc_pkg::*;
  import enc_ifu_pkg::*;

  // ==========================================================================
  // SETTINGS
  // ==========================================================================
  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned LATENCY = 10;
  localparam int unsigned COLD_BOUND = 200;  // cycles from the redirect to the target packet
  localparam int unsigned WARM_BOUND = 20;
  localparam logic [63:0] CODE_BASE = 64'h0000_0000_8070_0000;
  localparam logic [63:0] TARGET_OFFSET = 64'h40;
  localparam logic [63:0] LEAD = 64'h40;  // fetch starts two blocks ahead of the routine

  // Instruction words at the branch halfword
  localparam logic [31:0] C_J = 32'h0000_a00d;  // c.j .+34
  localparam logic [31:0] JAL = 32'h0220_006f;  // jal x0, .+34
  localparam logic [31:0] RET = 32'h0000_8067;  // jalr x0, 0(ra)
  localparam logic [31:0] JALR = 32'h0006_0067;  // jalr x0, 0(a2)
  localparam logic [31:0] ADDI = 32'h0000_0013;  // addi x0, x0, 0
  localparam logic [31:0] C_JR_A2 = 32'h0000_8602;
  localparam logic [31:0] C_JR_RA = 32'h0000_8082;
  localparam logic [31:0] C_BEQZ = 32'h0000_c10d;  // c.beqz a0, .+34
  localparam logic [31:0] BNE = 32'h0205_1163;  // bne a0, x0, .+34

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic          clk;
  logic          rst_n;
  csr_state_t    gct_csr;
  flush_t        gct_flush;
  idu_redirect_t idu_redirect;
  ftq_entry_t    ftq;
  logic          ftq_valid;
  logic          ftq_ready;
  fetch_packet_t fetch;
  logic          fetch_valid;
  itlb_req_t     itlb_req;
  pmp_req_t      pmp;
  iline_req_t    iline;
  iline_resp_t   iline_resp;
  logic          fence_i_done;
  hyp_trap_t     htrap;

  enc_ifu u_dut (
    .clk_i                 (clk),
    .rst_ni                (rst_n),
    .boot_addr_i           (CODE_BASE),
    .gct_csr_i             (gct_csr),
    .gct_flush_i           (gct_flush),
    .fxu_redirect_i        ('0),
    .idu_redirect_i        (idu_redirect),
    .bpu_ifu_ftq_i         (ftq),
    .bpu_ifu_ftq_valid_i   (ftq_valid),
    .ifu_bpu_ftq_ready_o   (ftq_ready),
    .bpu_ifu_prefetch_i    ('0),
    .ifu_idu_fetch_o       (fetch),
    .ifu_idu_fetch_valid_o (fetch_valid),
    .idu_ifu_fetch_ready_i (1'b1),
    .ifu_mmu_itlb_req_o    (itlb_req),
    .mmu_ifu_itlb_fill_i   ('0),
    .mmu_ifu_sfence_i      ('0),
    .ifu_mmu_pmp_o         (pmp),
    .mmu_ifu_pmp_fault_i   ('0),
    .ifu_dcu_iline_o       (iline),
    .dcu_ifu_iline_ready_i (1'b1),
    .dcu_ifu_iline_i       (iline_resp),
    .gct_ifu_fence_i_i     (1'b0),
    .ifu_gct_fence_i_done_o(fence_i_done),
    .lsu_gct_sq_empty_i    (1'b1),
    .ifu_gct_fetch_htrap_o (htrap)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // MEMORY
  // ==========================================================================
  // Every halfword is a c.nop unless a routine put something there
  logic [7:0] mem[logic [63:0]];

  function automatic logic [7:0] mem_byte(logic [63:0] addr);
    if (mem.exists(addr)) begin
      return mem[addr];
    end
    return addr[0] ? 8'h00 : 8'h01;
  endfunction

  task automatic put_word(logic [63:0] addr, logic [31:0] word, int bytes);
    for (int index = 0; index < bytes; index++) begin
      mem[addr+64'(index)] = word[index*8+:8];
    end
  endtask

  // ==========================================================================
  // BPU MODEL
  // ==========================================================================
  // One BTB entry, and 32-byte blocks from the last redirect as the BPU
  // forms them: a taken block ends right after its branch.
  logic        btb_valid;
  logic [63:0] btb_pc;
  int          btb_bytes;
  br_kind_e    btb_kind;
  logic [63:0] btb_target;
  logic [63:0] next_block;

  always_comb begin
    logic [63:0] block_end;

    block_end    = {next_block[63:5], 5'd0} + 64'd32;
    ftq          = '0;
    ftq.start_pc = next_block;
    ftq.end_pc   = block_end;
    ftq.target   = block_end;
    if (btb_valid && (btb_pc >= next_block) && (btb_pc < block_end)) begin
      ftq.taken   = 1'b1;
      ftq.br_pc   = btb_pc;
      ftq.br_kind = btb_kind;
      ftq.end_pc  = btb_pc + 64'(btb_bytes);
      ftq.target  = btb_target;
    end
    ftq_valid = rst_n;
  end

  always @(posedge clk) begin
    if (gct_flush.valid) begin
      next_block <= gct_flush.pc;
    end else if (idu_redirect.valid) begin
      next_block <= idu_redirect.pc;
    end else if (ftq_valid && ftq_ready) begin
      next_block <= ftq.taken ? ftq.target : ftq.end_pc;
    end
  end

  // ==========================================================================
  // DCU MODEL
  // ==========================================================================
  typedef struct {
    logic        buf_id;
    logic [41:0] line;
    int unsigned due;
  } fill_t;

  fill_t       fills[$];
  int unsigned cycle;
  int unsigned beat;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && iline.valid) begin
      fills.push_back('{buf_id: iline.buf_id, line: iline.line, due: cycle + LATENCY});
    end
  end

  always_comb begin
    iline_resp = '0;
    if ((fills.size() != 0) && (cycle >= fills[0].due)) begin
      iline_resp.valid  = 1'b1;
      iline_resp.buf_id = fills[0].buf_id;
      iline_resp.beat   = 2'(beat);
      iline_resp.last   = (beat == 3);
      for (int index = 0; index < 16; index++) begin
        iline_resp.data[index*8+:8] = mem_byte({16'b0, fills[0].line, 6'b0} + 64'(beat * 16 + index));
      end
    end
  end

  always @(posedge clk) begin
    if (iline_resp.valid) begin
      if (beat == 3) begin
        beat <= 0;
        void'(fills.pop_front());
      end else begin
        beat <= beat + 1;
      end
    end
  end

  // ==========================================================================
  // IDU MODEL
  // ==========================================================================
  typedef struct {
    fetch_packet_t packet;
    int unsigned   at;
  } taken_t;

  taken_t packets[$];

  always @(posedge clk) begin
    if (rst_n && fetch_valid) begin
      packets.push_back('{packet: fetch, at: cycle});
    end
  end

  // ==========================================================================
  // CHECKS
  // ==========================================================================
  typedef struct {
    logic [63:0] pc;
    int          first;
    int          last;
    logic        pred;
  } expect_t;

  int unsigned errors;
  int unsigned checks;
  int unsigned runs;

  // The packets of one call, from the specification's packet rules: the
  // packet of the branch's first byte carries the prediction and ends at the
  // end of the fetched instruction, a 4-byte instruction in the last
  // halfword ends in the next packet, and the target's chunk follows.
  // The IDU sees them within the bound, and with stream set in back-to-back
  // cycles.
  task automatic call(string what, logic [63:0] base, logic [63:0] branch, int fetched_bytes,
                      int bound, logic stream);
    expect_t     want      [$];
    expect_t     item;
    logic [63:0] branch_end;
    int unsigned start;
    int unsigned previous;
    int          waited;
    taken_t      got;

    branch_end = branch + 64'(fetched_bytes);
    for (logic [63:0] chunk = base - LEAD; chunk < branch_end; chunk += 64'd16) begin
      item.pc    = chunk;
      item.first = 0;
      item.last  = (branch_end - chunk > 64'd16) ? 16 : int'(branch_end - chunk);
      item.pred  = (chunk[63:4] == branch[63:4]);
      want.push_back(item);
    end
    want.push_back('{pc: base + TARGET_OFFSET, first: 0, last: 16, pred: 1'b0});

    packets.delete();
    gct_flush.valid <= 1'b1;
    gct_flush.pc    <= base - LEAD;
    @(posedge clk);
    gct_flush <= '0;
    start    = cycle;
    previous = 0;
    runs++;

    foreach (want[index]) begin
      waited = 0;
      while (packets.size() == 0 && waited < bound) begin
        @(posedge clk);
        waited++;
      end
      checks++;
      if (packets.size() == 0 || packets[0].at - start > bound) begin
        $error("%s: no packet at %h within %0d cycles of the redirect (fetch did not progress)",
               what, want[index].pc, bound);
        errors++;
        quiet();
        return;
      end
      got = packets.pop_front();
      if ((got.packet.pc != want[index].pc) || (int'(got.packet.first) != want[index].first)
          || (int'(got.packet.last) != want[index].last)
          || (got.packet.pred_taken != want[index].pred) || got.packet.exc.valid) begin
        $error("%s: packet %h first %0d last %0d pred %0b, expected %h first %0d last %0d pred %0b",
               what, got.packet.pc, got.packet.first, got.packet.last, got.packet.pred_taken,
               want[index].pc, want[index].first, want[index].last, want[index].pred);
        errors++;
        quiet();
        return;
      end
      if (want[index].pred && (got.packet.pred_offset != branch[3:0])) begin
        $error("%s: prediction at offset %0d, expected %0d", what, got.packet.pred_offset,
               branch[3:0]);
        errors++;
      end
      for (int offset = want[index].first; offset < want[index].last; offset++) begin
        if (got.packet.data[offset*8+:8] != mem_byte(want[index].pc + 64'(offset))) begin
          $error("%s: byte %h is %h, memory %h", what, want[index].pc + 64'(offset),
                 got.packet.data[offset*8+:8], mem_byte(want[index].pc + 64'(offset)));
          errors++;
          break;
        end
      end
      if (stream && (index != 0) && (got.at != previous + 1)) begin
        $error("%s: packet %h %0d cycles after the one before", what, want[index].pc,
               got.at - previous);
        errors++;
      end
      previous = got.at;
    end
    $display("tb: %s: target packet %0d cycles after the redirect", what, previous - start);
    quiet();
  endtask

  // A decode redirect with stop set ends fetch, and the fills in flight drain
  task automatic quiet();
    idu_redirect.valid <= 1'b1;
    idu_redirect.stop  <= 1'b1;
    idu_redirect.pc    <= CODE_BASE;
    @(posedge clk);
    idu_redirect <= '0;
    while (fills.size() != 0 || iline.valid) begin
      @(posedge clk);
    end
    repeat (8) @(posedge clk);
  endtask

  // One routine per case and place, in lines of its own, all written before
  // the first fetch: the BTB holds the old instruction's entry and memory
  // the new instruction. Each routine is called cold and then from the cache.
  typedef struct {
    string       what;
    logic [31:0] fetched;
    br_kind_e    kind;
    int          btb_bytes;
    logic [63:0] branch;
  } case_t;

  case_t cases[$];

  function automatic void add_case(string what, logic [31:0] fetched, br_kind_e kind,
                                   int btb_bytes);
    logic [63:0] base;

    for (int place = 0; place < 2; place++) begin
      base = CODE_BASE + 64'(cases.size() + 1) * 64'h100;
      cases.push_back('{what: what, fetched: fetched, kind: kind, btb_bytes: btb_bytes,
                        branch: base + ((place == 0) ? 64'h1e : 64'h0e)});
    end
  endfunction

  task automatic run_case(case_t item);
    logic [63:0] base;
    int          fetched_bytes;
    string       name;

    base          = {item.branch[63:8], 8'h00};
    fetched_bytes = (item.fetched[1:0] == 2'b11) ? 4 : 2;
    name          = $sformatf("%s at %h", item.what, item.branch);
    btb_valid     = 1'b1;
    btb_pc        = item.branch;
    btb_bytes     = item.btb_bytes;
    btb_kind      = item.kind;
    btb_target    = base + TARGET_OFFSET;
    call({name, " (cold)"}, base, item.branch, fetched_bytes, COLD_BOUND, 1'b0);
    call({name, " (warm)"}, base, item.branch, fetched_bytes, WARM_BOUND,
         fetched_bytes == item.btb_bytes);
  endtask

  // ==========================================================================
  // TEST
  // ==========================================================================
  initial begin
    rst_n        = 1'b0;
    gct_csr      = '0;
    gct_csr.priv = PRIV_M;
    gct_flush    = '0;
    idu_redirect = '0;
    next_block   = CODE_BASE;
    btb_valid    = 1'b0;
    btb_pc       = '0;
    btb_bytes    = 2;
    btb_kind     = BRK_NONE;
    btb_target   = '0;
    cycle        = 0;
    beat         = 0;
    errors       = 0;
    checks       = 0;
    runs         = 0;

    // New instruction over the old one's taken entry, at the last halfword
    // of the chunk that ends a 32-byte block (0x1e) and of the one that
    // starts it (0x0e)
    add_case("addi over c.j", ADDI, BRK_JAL, 2);
    add_case("jal over c.j", JAL, BRK_JAL, 2);
    add_case("ret over c.j", RET, BRK_JAL, 2);
    add_case("jalr over c.j", JALR, BRK_JAL, 2);
    add_case("addi over c.jr a2", ADDI, BRK_JALR, 2);
    add_case("c.jr ra over jal", C_JR_RA, BRK_JAL, 4);
    add_case("jal over c.jr ra", JAL, BRK_RET, 2);
    add_case("c.jr a2 over jalr", C_JR_A2, BRK_JALR, 4);
    add_case("c.beqz over bne", C_BEQZ, BRK_COND, 4);
    add_case("bne over c.beqz", BNE, BRK_COND, 2);
    add_case("c.j over jal", C_J, BRK_JAL, 4);
    add_case("c.j over ret", C_J, BRK_RET, 4);
    add_case("c.j over jalr", C_J, BRK_JALR, 4);

    // Entries that match the fetched instruction stream without a bubble
    add_case("jal under its own entry", JAL, BRK_JAL, 4);
    add_case("c.j under its own entry", C_J, BRK_JAL, 2);

    foreach (cases[index]) begin
      put_word(cases[index].branch, cases[index].fetched, (cases[index].fetched[1:0] == 2'b11) ? 4 : 2);
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (400) @(posedge clk);
    quiet();
    foreach (cases[index]) begin
      run_case(cases[index]);
    end

    $display("tb: %0d runs, %0d checks, %0d errors", runs, checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule

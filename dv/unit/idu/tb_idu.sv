// Unit testbench of the instruction decode unit.
module tb_idu;
  import enc_pkg::*;

  // The scoreboard keeps addresses and counts in 64-bit and 32-bit integers
  // and compares them with narrow DUT fields, relying on the usual extension
  // and truncation rules.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  // ==========================================================================
  // SETTINGS
  // ==========================================================================
  localparam int unsigned MAX_CYCLES     = 600_000;
  localparam int unsigned IDLE_LIMIT     = 3_000;    // cycles without dispatch
  localparam int unsigned RANDOM_PROGRAMS = 40;
  localparam int unsigned PROGRAM_LENGTH = 160;      // instructions
  localparam int unsigned LATENCY_LIMIT  = 4;        // redirect cycle 1, dispatch by cycle 5
  localparam longint unsigned RANDOM_BASE = 64'h0000_0000_4000_0000;
  localparam longint unsigned TRAP_VECTOR = 64'h0000_0000_0900_0000;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                                 clk;
  logic                                 rst_n;
  csr_state_t                           csr;
  flush_t                               gct_flush;
  redirect_t                            fxu_redirect;
  fetch_packet_t                        fetch;
  logic                                 fetch_valid;
  logic                                 fetch_ready;
  idu_redirect_t                        idu_redirect;
  logic [GCT_IDX_W-1:0]                 gct_free;
  logic                                 gct_empty;
  logic [PREG_W-1:0]                    free_int;
  logic [PREG_W-1:0]                    free_fp;
  logic [ISU_SIDES-1:0][ISU_CNT_W-1:0]  isu_free;
  logic [ISU_SIDES-1:0][BQ_IDX_W-1:0]   bq_free;
  logic [LSQ_IDX_W:0]                   lq_free;
  logic [LSQ_IDX_W:0]                   sq_free;
  disp_group_t                          dispatch;

  enc_idu u_dut (
    .clk_i                 (clk),
    .rst_ni                (rst_n),
    .gct_csr_i             (csr),
    .gct_flush_i           (gct_flush),
    .fxu_redirect_i        (fxu_redirect),
    .ifu_idu_fetch_i       (fetch),
    .ifu_idu_fetch_valid_i (fetch_valid),
    .idu_ifu_fetch_ready_o (fetch_ready),
    .idu_redirect_o        (idu_redirect),
    .gct_idu_free_i        (gct_free),
    .gct_idu_empty_i       (gct_empty),
    .map_idu_free_int_i    (free_int),
    .map_idu_free_fp_i     (free_fp),
    .isu_idu_free_i        (isu_free),
    .isu_idu_bq_free_i     (bq_free),
    .lsu_idu_lq_free_i     (lq_free),
    .lsu_idu_sq_free_i     (sq_free),
    .idu_dispatch_o        (dispatch)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // CASES
  // ==========================================================================
  typedef struct packed {
    logic        valid;
    logic [3:0]  fu;
    logic [5:0]  op;
    logic [1:0]  size;
    logic        sign;
    logic [2:0]  rm;
    logic        src1_valid;
    logic [5:0]  src1;
    logic        src2_valid;
    logic [5:0]  src2;
    logic        src3_valid;
    logic [5:0]  src3;
    logic        dst_valid;
    logic [5:0]  dst;
    logic [31:0] imm;
    logic        at_head;
    logic        exc_valid;
    logic [4:0]  cause;
    logic        first;
  } expect_uop_t;

  typedef struct {
    int unsigned run;
    logic [31:0] word;
    int unsigned length;
    int unsigned kind;
    bit          serial;
    bit          alone;
    expect_uop_t uop[2];
    string       text;
  } case_t;

  typedef struct {
    int unsigned     priv;
    int unsigned     fs;
    int unsigned     tvm;
    int unsigned     tw;
    int unsigned     tsr;
    int unsigned     virt;
    int unsigned     vs_fs;
    int unsigned     hu;
    int unsigned     vtvm;
    int unsigned     vtw;
    int unsigned     vtsr;
    longint unsigned base;
    int unsigned     first_case;
    int unsigned     count;
  } run_t;

  case_t       cases[$];
  run_t        runs[$];
  int unsigned filler;
  int unsigned seen[];

  int unsigned errors;

  function automatic longint unsigned hex_value(string token);
    longint unsigned value;
    value = 0;
    for (int i = 0; i < token.len(); i++) begin
      byte c;
      c = token[i];
      if (c >= "0" && c <= "9") value = (value << 4) | longint'(c - "0");
      else if (c >= "a" && c <= "f") value = (value << 4) | longint'(c - "a" + 10);
      else if (c >= "A" && c <= "F") value = (value << 4) | longint'(c - "A" + 10);
    end
    return value;
  endfunction

  function automatic void split_hex(string line, ref longint unsigned values[$], ref string text);
    string token;
    values.delete();
    token = "";
    text  = "";
    for (int i = 0; i <= line.len(); i++) begin
      byte c;
      c = (i < line.len()) ? line[i] : " ";
      if (c == "#") begin
        text = line.substr(i + 2, line.len() - 2);
        break;
      end
      if (c == " " || c == "\n" || c == "\t") begin
        if (token.len() != 0) begin
          values.push_back(hex_value(token));
        end
        token = "";
      end else begin
        token = {token, string'(c)};
      end
    end
    if (token.len() != 0) begin
      values.push_back(hex_value(token));
    end
  endfunction

  function automatic expect_uop_t to_uop(ref longint unsigned values[$], input int base);
    expect_uop_t result;
    result.valid      = values[base];
    result.fu         = values[base+1];
    result.op         = values[base+2];
    result.size       = values[base+3];
    result.sign       = values[base+4];
    result.rm         = values[base+5];
    result.src1_valid = values[base+6];
    result.src1       = values[base+7];
    result.src2_valid = values[base+8];
    result.src2       = values[base+9];
    result.src3_valid = values[base+10];
    result.src3       = values[base+11];
    result.dst_valid  = values[base+12];
    result.dst        = values[base+13];
    result.imm        = values[base+14];
    result.at_head    = values[base+15];
    result.exc_valid  = values[base+16];
    result.cause      = values[base+17];
    result.first      = values[base+18];
    return result;
  endfunction

  task automatic load_cases(string path);
    int               file;
    string            line;
    string            text;
    longint unsigned  values[$];
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("ERROR: cannot open case file %s", path);
      finish_test(1);
      return;
    end
    while (!$feof(file)) begin
      line = "";
      void'($fgets(line, file));
      if (line.len() < 2) continue;
      split_hex(line.substr(2, line.len() - 1), values, text);
      if (line[0] == "R" && values.size() == 14) begin
        run_t run;
        run.priv = values[1];
        run.fs = values[2];
        run.tvm = values[3];
        run.tw = values[4];
        run.tsr = values[5];
        run.virt = values[6];
        run.vs_fs = values[7];
        run.hu = values[8];
        run.vtvm = values[9];
        run.vtw = values[10];
        run.vtsr = values[11];
        run.base = values[12];
        run.first_case = cases.size();
        run.count = values[13];
        runs.push_back(run);
      end else if ((line[0] == "C" || line[0] == "F") && values.size() == 44) begin
        case_t item;
        item.run    = values[0];
        item.word   = values[1];
        item.length = values[2];
        item.kind   = values[3];
        item.serial = values[4];
        item.alone  = values[5];
        item.uop[0] = to_uop(values, 6);
        item.uop[1] = to_uop(values, 25);
        item.text   = text;
        if (line[0] == "F") filler = cases.size();
        cases.push_back(item);
      end else begin
        $display("ERROR: unparsed case line: %s", line);
        errors++;
      end
    end
    $fclose(file);
    seen = new[cases.size()];
  endtask

  // ==========================================================================
  // MEMORY AND BRANCH TARGET MODEL
  // ==========================================================================
  byte unsigned    memory[longint unsigned];
  int unsigned     inst_at[longint unsigned];
  longint unsigned btb_target[longint unsigned];
  int unsigned     btb_kind[longint unsigned];
  int unsigned     btb_length[longint unsigned];
  bit              btb_learns;
  int unsigned     fault_chunk[longint unsigned];  // faults until its trap is seen
  bit              refused_granule[longint unsigned];  // PMP refuses it until its trap

  function automatic byte unsigned read_byte(longint unsigned address);
    if (memory.exists(address)) return memory[address];
    return address[0] ? 8'h00 : 8'h01;
  endfunction

  function automatic void clear_memory();
    memory.delete();
    inst_at.delete();
    btb_target.delete();
    btb_kind.delete();
    btb_length.delete();
    fault_chunk.delete();
    refused_granule.delete();
  endfunction

  function automatic void place(longint unsigned address, int unsigned index);
    inst_at[address] = index;
    for (int b = 0; b < cases[index].length; b++) begin
      memory[address + b] = cases[index].word[8*b+:8];
    end
  endfunction

  function automatic longint unsigned jump_target(longint unsigned pc, logic [31:0] imm);
    return pc + {{32{imm[31]}}, imm};
  endfunction

  // ==========================================================================
  // TEST STATE
  // ==========================================================================
  longint unsigned cycle;
  bit              trace;
  longint unsigned last_dispatch_cycle;
  longint unsigned dispatched_insts;
  longint unsigned dispatched_groups;
  longint unsigned checked_insts;

  // Fetch model
  longint unsigned fetch_pc;
  bit              fetch_active;
  int unsigned     bubble_percent;

  // Expected path
  longint unsigned expect_pc;
  bit              stopped;
  bit              unknown_path;
  bit              resume_pending;
  longint unsigned resume_pc;
  longint unsigned resume_cycle;
  int unsigned     scalar_left;
  bit              serial_pending;
  longint unsigned last_group_pc;

  // Back end model
  int unsigned     gct_used;
  int unsigned     stall_percent;
  bit              flush_request;
  bit              scalar_mode_next;
  bit              scalar_mode_now;
  csr_state_t      csr_base;
  flush_t          flush_next;
  bit              mispredict_request;
  longint unsigned mispredict_pc;
  bit              trap_on_fetch_fault;
  longint unsigned fault_flush_cycle;
  longint unsigned fault_flush_pc;
  bit              fault_flush_pending;

  // Design review finding 3
  bit              finding3_active;
  longint unsigned finding3_load_pc;
  int unsigned     finding3_scalar_flushes;
  bit              finding3_trapped;

  task automatic finish_test(bit failed);
    if (u_dut.u_chk.failures != 0) begin
      $display("ERROR: %0d assertion failures in the bound checker", u_dut.u_chk.failures);
      errors += u_dut.u_chk.failures;
    end
    if (failed || errors != 0) begin
      $display("TEST FAILED (%0d errors)", errors);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  endtask

  function automatic void fail(string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $display("TEST FAILED (too many errors)");
      $finish;
    end
  endfunction

  // ==========================================================================
  // SCOREBOARD
  // ==========================================================================
  function automatic string uop_text(uop_t u);
    return $sformatf("fu %0d op %0d size %0d sign %0d rm %0d s1 %0d/%02h s2 %0d/%02h s3 %0d/%02h d %0d/%02h imm %08h head %0d exc %0d/%0d first %0d",
                     u.fu, u.op, u.size, u.sign, u.rm, u.src1_valid, u.src1, u.src2_valid, u.src2,
                     u.src3_valid, u.src3, u.dst_valid, u.dst, u.imm, u.at_head, u.exc.valid,
                     u.exc.cause, u.first);
  endfunction

  function automatic bit uop_equal(uop_t got, expect_uop_t e);
    bit ok;
    ok = got.valid && got.fu == fu_e'(e.fu) && got.op == e.op && got.size == mem_size_e'(e.size)
         && got.sign == e.sign && got.rm == e.rm && got.src1_valid == e.src1_valid
         && got.src2_valid == e.src2_valid && got.src3_valid == e.src3_valid
         && got.dst_valid == e.dst_valid && got.imm == e.imm && got.at_head == e.at_head
         && got.exc.valid == e.exc_valid && got.first == e.first;
    if (e.src1_valid) ok &= (got.src1 == e.src1);
    if (e.src2_valid) ok &= (got.src2 == e.src2);
    if (e.src3_valid) ok &= (got.src3 == e.src3);
    if (e.dst_valid) ok &= (got.dst == e.dst);
    if (e.exc_valid) ok &= (got.exc.cause == exc_cause_e'(e.cause));
    return ok;
  endfunction

  function automatic void schedule_resume(longint unsigned pc);
    if (!resume_pending) begin
      resume_pending = 1'b1;
      resume_pc      = pc;
      resume_cycle   = cycle + 2 + $urandom_range(0, 6);
    end
  endfunction

  function automatic void check_group(disp_group_t group);
    longint unsigned pc;
    int unsigned     slot;
    int unsigned     insts;
    int unsigned     queue_branches;
    bit              last_taken;
    bit              group_single;
    bit              was_scalar;

    dispatched_groups++;
    last_dispatch_cycle = cycle;
    if (trace) begin
      $display("%0d: group %h length %0d uops %0d%0d%0d br %0d taken %0d", cycle, group.start_pc,
               group.length, group.uop[0].valid, group.uop[1].valid, group.uop[2].valid, group.br.valid, group.ends_taken);
    end
    if (!resume_pending && !unknown_path && !stopped) last_group_pc = group.start_pc;
    was_scalar          = csr.scalar_mode || scalar_left != 0;
    if (scalar_left != 0) scalar_left--;
    if (group.serial) serial_pending = 1'b1;

    // Finding 3: the faulting load either sits alone and traps, or the
    // group is replayed one instruction at a time
    if (finding3_active && group.start_pc <= finding3_load_pc
        && finding3_load_pc < group.start_pc + group.length) begin
      if (group.length != 4 || group.start_pc != finding3_load_pc) begin
        finding3_scalar_flushes++;
        flush_next        = '0;
        flush_next.valid  = 1'b1;
        flush_next.kind   = FLUSH_SCALAR;
        flush_next.pc     = group.start_pc;
        flush_next.scalar = 1'b1;
        flush_request     = 1'b1;
      end else begin
        finding3_trapped  = 1'b1;
        flush_next        = '0;
        flush_next.valid  = 1'b1;
        flush_next.kind   = FLUSH_TRAP;
        flush_next.pc     = TRAP_VECTOR;
        flush_request     = 1'b1;
      end
    end

    if (stopped && !unknown_path) begin
      fail($sformatf("group at %h dispatched while fetch should be stopped", group.start_pc));
      unknown_path = 1'b1;
    end
    if (unknown_path) return;
    if (group.start_pc != expect_pc) begin
      // Report, then follow the unit's path to find further faults
      fail($sformatf("group starts at %h, expected %h", group.start_pc, expect_pc));
    end

    for (int u = 0; u < SLOTS; u++) begin
      if (group.uop[u].valid && group.uop[u].side != 1'b0
          && (group.uop[u].fu == FU_MUL || group.uop[u].fu == FU_DIV || group.uop[u].fu == FU_SYS)) begin
        fail($sformatf("group at %h: slot %0d (fu %0d) not on side 0", group.start_pc, u, group.uop[u].fu));
      end
    end

    pc             = group.start_pc;
    slot           = 0;
    insts          = 0;
    queue_branches = 0;
    last_taken     = 1'b0;
    while (slot < SLOTS && group.uop[slot].valid) begin
      int unsigned     index;
      case_t           item;
      expect_uop_t     main_uop;
      bit              straddle_fault;
      bit              fetch_fault;
      longint unsigned fault_key;
      longint unsigned next;

      if (last_taken) begin
        fail($sformatf("instruction at %h follows a taken branch in its group", pc));
      end
      if (!inst_at.exists(pc) && (memory.exists(pc) || memory.exists(pc + 1))) begin
        // Wrong path into the middle of an instruction: no reference
        unknown_path = 1'b1;
        return;
      end
      index = inst_at.exists(pc) ? inst_at[pc] : filler;
      item     = cases[index];
      main_uop    = item.uop[0];

      fetch_fault    = fault_chunk.exists(pc & ~64'hF) || refused_granule.exists(pc & ~64'h3);
      straddle_fault = !fetch_fault && item.length == 4
                       && ((pc[3:0] == 4'hE && fault_chunk.exists((pc & ~64'hF) + 16))
                           || refused_granule.exists((pc + 2) & ~64'h3));
      fault_key      = fault_chunk.exists(pc & ~64'hF) ? (pc & ~64'hF)
                     : refused_granule.exists(pc & ~64'h3) ? (pc & ~64'h3)
                     : (pc[3:0] == 4'hE && fault_chunk.exists((pc & ~64'hF) + 16)) ? (pc & ~64'hF) + 16
                     : (pc + 2) & ~64'h3;
      if (fetch_fault || straddle_fault) begin
        main_uop           = '0;
        main_uop.valid     = 1'b1;
        main_uop.exc_valid = 1'b1;
        main_uop.cause     = fault_chunk.exists(fault_key) ? fault_chunk[fault_key] : EXC_INSTR_ACCESS;
        main_uop.first     = 1'b1;
        item.uop[1]     = '0;
        item.alone      = 1'b1;
        item.serial     = 1'b0;
        item.kind       = BRK_NONE;
      end

      if (trace) $display("    %h %s%s", pc, item.text, fetch_fault || straddle_fault ? " (fetch fault)" : "");
      if (!uop_equal(group.uop[slot], main_uop)) begin
        fail($sformatf("%h '%s' slot %0d: got %s", pc, item.text, slot, uop_text(group.uop[slot])));
      end
      if (group.uop[slot].rvc != (item.length == 2)
          || group.uop[slot].pc_offset != 4'(pc - group.start_pc)) begin
        fail($sformatf("%h '%s': rvc %0d offset %0d", pc, item.text, group.uop[slot].rvc,
                       group.uop[slot].pc_offset));
      end
      if (straddle_fault != group.uop[slot].exc_tval_hi) begin
        fail($sformatf("%h: exc_tval_hi %0d, expected %0d", pc, group.uop[slot].exc_tval_hi,
                       straddle_fault));
      end
      slot++;
      if (item.uop[1].valid) begin
        if (slot >= SLOTS || !uop_equal(group.uop[slot], item.uop[1])
            || group.uop[slot].pc_offset != 4'(pc - group.start_pc)) begin
          fail($sformatf("%h '%s' second micro-op: got %s", pc, item.text,
                         slot < SLOTS ? uop_text(group.uop[slot]) : "none"));
        end
        slot++;
      end
      insts++;
      checked_insts++;
      seen[index]++;
      if ((item.alone || item.serial) && !(insts == 1 && (slot >= SLOTS || !group.uop[slot].valid))) begin
        fail($sformatf("%h '%s' must be alone in its group", pc, item.text));
      end

      // Next pc along the path the front end follows
      next = pc + item.length;
      if (item.kind == BRK_COND) begin
        queue_branches++;
        if (group.br.valid && group.br.pred_taken) begin
          next       = group.br.pred_target;
          last_taken = 1'b1;
        end
      end else if (!fetch_fault && !straddle_fault && main_uop.fu == FU_BR && main_uop.op == BR_JAL) begin
        next       = jump_target(pc, main_uop.imm);
        last_taken = 1'b1;
      end else if (!fetch_fault && !straddle_fault && main_uop.fu == FU_BR && main_uop.op == BR_JALR) begin
        queue_branches++;
        if (group.br.valid && group.br.pred_taken) begin
          next       = group.br.pred_target;
          last_taken = 1'b1;
        end else begin
          if (group.br.valid && group.br.pred_target != pc + item.length) begin
            fail($sformatf("%h: JALR the BTB missed has target %h", pc, group.br.pred_target));
          end
          stopped = 1'b1;
        end
      end
      if (group.br.valid && (item.kind == BRK_COND || (main_uop.fu == FU_BR && main_uop.op == BR_JALR))
          && !fetch_fault && !straddle_fault) begin
        if (group.br.slot != SLOT_W'(slot - (item.uop[1].valid ? 2 : 1)) || group.br.kind != br_kind_e'(item.kind)) begin
          fail($sformatf("%h: branch record slot %0d kind %0d", pc, group.br.slot, group.br.kind));
        end
      end
      if (fetch_fault || straddle_fault) begin
        // The trap handler mends the page. The rest of the faulting packet
        // is dropped, so wait for the trap flush.
        fault_chunk.delete(fault_key);
        refused_granule.delete(fault_key);
        if (trap_on_fetch_fault && !fault_flush_pending) begin
          fault_flush_pending = 1'b1;
          fault_flush_cycle   = cycle + 3;
          fault_flush_pc      = pc;
        end
        unknown_path = 1'b1;
        return;
      end
      if (stopped || next != pc + item.length) begin
        schedule_resume(pc + item.length);
      end
      pc = next;
      if (stopped) break;
    end

    dispatched_insts += insts;
    if (slot < SLOTS && group.uop[slot].valid) begin
      fail($sformatf("group at %h has micro-ops after a stop", group.start_pc));
    end
    if (queue_branches > 1) fail($sformatf("group at %h has %0d queue branches", group.start_pc, queue_branches));
    if ((queue_branches == 1) != group.br.valid) fail($sformatf("group at %h branch record valid %0d", group.start_pc, group.br.valid));
    if (group.ends_taken != last_taken) fail($sformatf("group at %h ends_taken %0d", group.start_pc, group.ends_taken));
    if (group.length != 4'(pc - group.start_pc) && !last_taken && !stopped) begin
      fail($sformatf("group at %h length %0d", group.start_pc, group.length));
    end
    group_single = (insts == 1);
    if (was_scalar && !group_single) fail($sformatf("group at %h has %0d instructions in scalar mode", group.start_pc, insts));
    expect_pc = pc;
  endfunction

  // ==========================================================================
  // CYCLE PROCESS
  // ==========================================================================
  function automatic void restart(longint unsigned pc);
    fetch_pc       = pc;
    last_group_pc  = pc;
    fetch_active   = 1'b1;
    expect_pc      = pc;
    stopped        = 1'b0;
    unknown_path   = 1'b0;
    resume_pending = 1'b0;
    serial_pending = 1'b0;
  endfunction

  function automatic fetch_packet_t build_packet();
    fetch_packet_t   packet;
    longint unsigned chunk;
    chunk         = fetch_pc & ~64'hF;
    packet        = '0;
    packet.pc          = chunk;
    packet.first       = fetch_pc[3:0];
    packet.last        = 5'd16;
    packet.meta.ghist  = 16'(cycle);
    for (int b = 0; b < FETCH_BYTES; b++) begin
      packet.data[8*b+:8] = read_byte(chunk + b);
    end
    for (int offset = fetch_pc[3:0]; offset < FETCH_BYTES; offset += 2) begin
      if (btb_kind.exists(chunk + offset)) begin
        packet.pred_taken  = 1'b1;
        packet.pred_offset = 4'(offset);
        packet.pred_kind   = br_kind_e'(btb_kind[chunk + offset]);
        packet.pred_target = btb_target[chunk + offset];
        packet.meta.btb_hit = 1'b1;
        if (offset + btb_length[chunk + offset] <= FETCH_BYTES) begin
          packet.last = 5'(offset + btb_length[chunk + offset]);
        end
        break;
      end
    end
    if (fault_chunk.exists(chunk)) begin
      packet.exc.valid = 1'b1;
      packet.exc.cause = exc_cause_e'(fault_chunk[chunk]);
    end

    // A refused first granule faults the packet, a later one cuts it short
    for (int offset = fetch_pc[3:0] & 4'hC; offset < FETCH_BYTES && !packet.exc.valid; offset += 4) begin
      if (refused_granule.exists(chunk + offset)) begin
        if (offset == (fetch_pc[3:0] & 4'hC)) begin
          packet.exc.valid = 1'b1;
          packet.exc.cause = EXC_INSTR_ACCESS;
        end else if (offset < packet.last) begin
          packet.last       = 5'(offset);
          packet.pred_taken = 1'b0;
          packet.pmp_cut    = 1'b1;
        end
        break;
      end
    end

    if (packet.pmp_cut) begin
      fetch_pc = chunk + packet.last;
    end else begin
      fetch_pc = packet.pred_taken && !packet.exc.valid ? packet.pred_target : chunk + 16;
    end
    if (trace) begin
      $display("%0d: packet %h first %0d last %0d pred %0d at %0d to %h exc %0d", cycle, packet.pc,
               packet.first, packet.last, packet.pred_taken, packet.pred_offset, packet.pred_target, packet.exc.valid);
    end
    return packet;
  endfunction

  function automatic void drive_resources();
    bit tight;
    tight     = ($urandom_range(0, 99) < stall_percent);
    gct_free <= tight ? GCT_IDX_W'($urandom_range(0, 1)) : GCT_IDX_W'(GCT_DEPTH - (gct_used > 23 ? 23 : gct_used));
    free_int <= tight ? PREG_W'($urandom_range(0, 3)) : PREG_W'(40);
    free_fp  <= tight ? PREG_W'($urandom_range(0, 3)) : PREG_W'(30);
    lq_free  <= tight ? 5'($urandom_range(0, 2)) : 5'd16;
    sq_free  <= tight ? 5'($urandom_range(0, 2)) : 5'd16;
    for (int s = 0; s < ISU_SIDES; s++) begin
      isu_free[s] <= tight ? 5'($urandom_range(0, 3)) : 5'($urandom_range(3, 20));
      bq_free[s]  <= tight ? 3'($urandom_range(0, 1)) : 3'($urandom_range(0, 6));
    end
  endfunction

  always @(posedge clk) begin
    bit flushing;
    cycle++;
    if (cycle > MAX_CYCLES) begin
      fail("cycle watchdog");
      finish_test(1);
    end
    if (!rst_n) begin
      fetch_valid  <= 1'b0;
      gct_flush    <= '0;
      fxu_redirect <= '0;
      gct_used      = 0;
      gct_empty    <= 1'b1;
      csr          <= csr_base;
      drive_resources();
    end else begin
      if (dispatch.valid && (gct_flush.valid || fxu_redirect.valid)) begin
        fail("dispatch in a flush cycle");
      end
      if (dispatch.valid && serial_pending && !gct_empty && !gct_flush.valid) begin
        fail("dispatch behind a serializer before the completion table drained");
      end
      if (gct_empty) serial_pending = 1'b0;

      // Flushes seen this cycle
      flushing = gct_flush.valid || fxu_redirect.valid;
      if (dispatch.valid && !flushing) begin
        check_group(dispatch);
      end
      if (trace && (flushing || idu_redirect.valid)) begin
        $display("%0d: flush %0d mispredict %0d decode redirect %0d to %h stop %0d kind %0d", cycle,
                 gct_flush.valid, fxu_redirect.valid, idu_redirect.valid,
                 gct_flush.valid ? gct_flush.pc : fxu_redirect.valid ? fxu_redirect.target : idu_redirect.pc,
                 idu_redirect.stop, idu_redirect.br_kind);
      end
      if (flushing || idu_redirect.valid) begin
        fetch_valid <= 1'b0;
      end
      if (gct_flush.valid) begin
        restart(gct_flush.pc);
        scalar_left = gct_flush.scalar ? 3 : 0;
        gct_used    = 0;
      end else if (fxu_redirect.valid) begin
        restart(fxu_redirect.target);
        scalar_left = 0;
      end else if (idu_redirect.valid) begin
        fetch_pc     = idu_redirect.pc;
        fetch_active = !idu_redirect.stop;
        if (idu_redirect.br_kind == BRK_NONE) begin
          btb_kind.delete(idu_redirect.br_pc);
        end else if (btb_learns && idu_redirect.taken && !idu_redirect.stop
                     && inst_at.exists(idu_redirect.br_pc)) begin
          btb_kind[idu_redirect.br_pc]   = idu_redirect.br_kind;
          btb_target[idu_redirect.br_pc] = idu_redirect.pc;
          btb_length[idu_redirect.br_pc] = cases[inst_at[idu_redirect.br_pc]].length;
        end
      end
      if (dispatch.valid) gct_used++;

      // Fetch model
      if (!flushing && !idu_redirect.valid) begin
        if (fetch_valid && fetch_ready) begin
          fetch_valid <= 1'b0;
        end
        if ((!fetch_valid || fetch_ready) && fetch_active
            && $urandom_range(0, 99) >= bubble_percent) begin
          fetch       <= build_packet();
          fetch_valid <= 1'b1;
        end
      end

      // Completion table and flush requests
      if (gct_used != 0 && $urandom_range(0, 2) == 0) gct_used--;
      gct_empty    <= (gct_used == 0);
      gct_flush    <= '0;
      fxu_redirect <= '0;
      if (flush_request) begin
        gct_flush    <= flush_next;
        scalar_mode_now = scalar_mode_next;
        flush_request = 1'b0;
      end else if (fault_flush_pending && cycle >= fault_flush_cycle) begin
        gct_flush.valid <= 1'b1;
        gct_flush.kind  <= FLUSH_TRAP;
        gct_flush.pc    <= fault_flush_pc;
        fault_flush_pending = 1'b0;
      end else if (mispredict_request) begin
        fxu_redirect.valid  <= 1'b1;
        fxu_redirect.target <= mispredict_pc;
        mispredict_request   = 1'b0;
      end else if (resume_pending && cycle >= resume_cycle && !flushing) begin
        fxu_redirect.valid  <= 1'b1;
        fxu_redirect.target <= resume_pc;
        resume_pending       = 1'b0;
      end
      drive_resources();
      csr             <= csr_base;
      csr.scalar_mode <= scalar_mode_now;
    end
  end

  // ==========================================================================
  // PHASES
  // ==========================================================================
  task automatic reset_dut();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    if (dispatch.valid || idu_redirect.valid || fetch_ready) begin
      fail("outputs not idle in reset");
    end
    rst_n <= 1'b1;
  endtask

  task automatic request_flush(longint unsigned pc, bit scalar);
    flush_next        = '0;
    flush_next.valid  = 1'b1;
    flush_next.kind   = FLUSH_REFETCH;
    flush_next.pc     = pc;
    flush_next.scalar = scalar;
    flush_request     = 1'b1;
    @(posedge clk);
    @(posedge clk);
  endtask

  task automatic wait_progress(string what, int unsigned idle_limit);
    if (cycle - last_dispatch_cycle > idle_limit) begin
      fail($sformatf("no dispatch for %0d cycles during %s", idle_limit, what));
      finish_test(1);
    end
    if (cycle > MAX_CYCLES) begin
      fail("cycle watchdog");
      finish_test(1);
    end
  endtask

  function automatic void set_csr(run_t r);
    csr_base      = '0;
    csr_base.priv = priv_e'(r.priv);
    csr_base.fs   = 2'(r.fs);
    csr_base.tvm  = r.tvm[0];
    csr_base.tw   = r.tw[0];
    csr_base.tsr  = r.tsr[0];
    csr_base.virt  = r.virt[0];
    csr_base.vs_fs = 2'(r.vs_fs);
    csr_base.hu    = r.hu[0];
    csr_base.vtvm  = r.vtvm[0];
    csr_base.vtw   = r.vtw[0];
    csr_base.vtsr  = r.vtsr[0];
  endfunction

  // Every case of every run, in image order, twice: the second pass finds
  // the JALs learned by the BTB model
  task automatic decode_runs();
    foreach (runs[r]) begin
      longint unsigned address;
      int unsigned     last_index;
      clear_memory();
      address = runs[r].base;
      for (int i = 0; i < runs[r].count; i++) begin
        place(address, runs[r].first_case + i);
        address += cases[runs[r].first_case + i].length;
      end
      last_index = runs[r].first_case + runs[r].count - 1;
      set_csr(runs[r]);
      for (int pass = 0; pass < 2; pass++) begin
        int unsigned seen_count;
        seen_count = seen[last_index];
        request_flush(runs[r].base, 1'b0);
        last_dispatch_cycle = cycle;
        while (seen[last_index] == seen_count) begin
          @(posedge clk);
          wait_progress($sformatf("decode run %0d", r), IDLE_LIMIT);
        end
      end
    end
    foreach (runs[r]) begin
      for (int i = 0; i < runs[r].count; i++) begin
        if (seen[runs[r].first_case + i] == 0) begin
          fail($sformatf("case '%s' of run %0d never dispatched", cases[runs[r].first_case + i].text, r));
        end
      end
    end
  endtask

  // Random programs from the run 0 cases, with random predictions, faults,
  // flushes, scalar windows and one reset in mid-traffic
  task automatic random_programs();
    int unsigned pool[$];
    bit          reset_done;
    reset_done = 1'b0;
    for (int i = 0; i < runs[0].count; i++) begin
      pool.push_back(runs[0].first_case + i);
    end
    set_csr(runs[0]);
    for (int program_index = 0; program_index < RANDOM_PROGRAMS; program_index++) begin
      longint unsigned base;
      longint unsigned address;
      longint unsigned starts[$];
      longint unsigned end_pc;
      int unsigned     loops;
      clear_memory();
      base    = RANDOM_BASE + 64'(program_index) * 64'h10000 + 64'(2 * $urandom_range(0, 7));
      address = base;
      for (int i = 0; i < PROGRAM_LENGTH; i++) begin
        int unsigned index;
        index = pool[$urandom_range(0, pool.size() - 1)];
        place(address, index);
        starts.push_back(address);
        address += cases[index].length;
      end
      end_pc = address;

      // Predictions: right, wrong and on non-branches
      foreach (starts[i]) begin
        case_t item;
        int unsigned roll;
        item    = cases[inst_at[starts[i]]];
        roll = $urandom_range(0, 99);
        if (item.kind == BRK_COND && roll < 50) begin
          btb_kind[starts[i]]   = BRK_COND;
          btb_target[starts[i]] = jump_target(starts[i], item.uop[0].imm);
          btb_length[starts[i]] = item.length;
        end else if (item.uop[0].fu == FU_BR && item.uop[0].op == BR_JAL && roll < 60) begin
          btb_kind[starts[i]]   = item.kind;
          btb_target[starts[i]] = roll < 45 ? jump_target(starts[i], item.uop[0].imm)
                                            : starts[$urandom_range(0, starts.size() - 1)];
          btb_length[starts[i]] = item.length;
        end else if (item.uop[0].fu == FU_BR && item.uop[0].op == BR_JALR && roll < 50) begin
          btb_kind[starts[i]]   = item.kind;
          btb_target[starts[i]] = starts[$urandom_range(0, starts.size() - 1)];
          btb_length[starts[i]] = item.length;
        end else if (item.kind == BRK_NONE && roll < 3) begin
          // A stale entry on a non-branch, at its first or second halfword
          longint unsigned entry;
          entry = starts[i] + ((item.length == 4 && $urandom_range(0, 1) == 1) ? 2 : 0);
          btb_kind[entry]   = BRK_JAL;
          btb_target[entry] = starts[$urandom_range(0, starts.size() - 1)];
          btb_length[entry] = $urandom_range(0, 3) == 0 ? 6 : 2;
        end
        if ($urandom_range(0, 199) == 0) begin
          fault_chunk[starts[i] & ~64'hF] = $urandom_range(0, 1) ? EXC_INSTR_PAGE : EXC_INSTR_ACCESS;
        end
        if ($urandom_range(0, 149) == 0) begin
          // On a halfword of the instruction, so none lies past the image
          refused_granule[(starts[i] + ((item.length == 4 && $urandom_range(0, 1)) ? 2 : 0))
                          & ~64'h3] = 1'b1;
        end
      end

      bubble_percent = $urandom_range(0, 40);
      stall_percent  = $urandom_range(0, 60);
      trap_on_fetch_fault = 1'b1;
      scalar_mode_next = ($urandom_range(0, 7) == 0);
      request_flush(base, $urandom_range(0, 3) == 0);
      last_dispatch_cycle = cycle;
      loops = 0;
      while (!(expect_pc >= end_pc && expect_pc < end_pc + 64 && !unknown_path && !resume_pending)
             && loops < 20_000) begin
        int unsigned roll;
        @(posedge clk);
        loops++;
        wait_progress($sformatf("random program %0d", program_index), IDLE_LIMIT);
        roll = $urandom_range(0, 999);
        if (roll < 3 && !flush_request && !resume_pending) begin
          // Scalar flush of the last dispatched group
          flush_next        = '0;
          flush_next.valid  = 1'b1;
          flush_next.kind   = FLUSH_SCALAR;
          flush_next.pc     = last_group_pc;
          flush_next.scalar = 1'b1;
          flush_request     = 1'b1;
        end else if (roll == 3 && program_index == RANDOM_PROGRAMS / 2 && !reset_done) begin
          // Reset in mid-traffic, then fetch restarts at the program start
          reset_dut();
          gct_used = 0;
          restart(base);
          scalar_left = 0;
          last_dispatch_cycle = cycle;
          $display("reset in mid-traffic at cycle %0d", cycle);
          reset_done = 1'b1;
        end
      end
      if (loops >= 20_000) begin
        fail($sformatf("random program %0d did not reach its end", program_index));
      end
    end
    scalar_mode_next = 1'b0;
    trap_on_fetch_fault = 1'b0;
  endtask

  // Redirect to first dispatch, front end and resources ready
  task automatic latency_test();
    longint unsigned start;
    longint unsigned pc;
    clear_memory();
    pc = RANDOM_BASE + 64'h80_0000;
    for (int i = 0; i < 16; i++) begin
      place(pc + 4 * i, runs[0].first_case);
    end
    bubble_percent = 0;
    stall_percent  = 0;
    request_flush(pc, 1'b0);
    repeat (40) @(posedge clk);
    mispredict_pc      = pc;
    mispredict_request = 1'b1;
    @(posedge clk);
    start = cycle;
    while (!dispatch.valid) begin
      @(posedge clk);
      if (cycle - start > 20) break;
    end
    $display("first dispatch %0d cycles after the redirect cycle (limit %0d)", cycle - start,
             LATENCY_LIMIT);
    if (cycle - start > LATENCY_LIMIT) begin
      fail("redirect to dispatch latency over the limit");
    end
    repeat (20) @(posedge clk);
  endtask

  // A faulting load grouped with a JAL the BTB does not hold
  task automatic finding3_test();
    longint unsigned pc;
    int unsigned     load_case;
    int unsigned     jal_case;
    load_case = 0;
    jal_case  = 0;
    foreach (cases[i]) begin
      if (cases[i].run == 0 && cases[i].text.substr(0, 2) == "ld " && load_case == 0) load_case = i;
      if (cases[i].run == 0 && cases[i].text.substr(0, 3) == "jal " && jal_case == 0) jal_case = i;
    end
    clear_memory();
    btb_learns = 1'b0;
    pc = RANDOM_BASE + 64'h90_0000;
    place(pc, load_case);
    place(pc + 4, jal_case);
    finding3_active         = 1'b1;
    finding3_load_pc        = pc;
    finding3_scalar_flushes = 0;
    finding3_trapped        = 1'b0;
    stall_percent           = 0;
    request_flush(pc, 1'b0);
    last_dispatch_cycle = cycle;
    while (!finding3_trapped) begin
      @(posedge clk);
      wait_progress("finding 3", 200);
      if (finding3_scalar_flushes > 2) begin
        fail("faulting load regrouped with the surprise JAL after a scalar flush");
        break;
      end
    end
    $display("finding 3: %0d scalar flush(es), trap taken %0d", finding3_scalar_flushes,
             finding3_trapped);
    finding3_active = 1'b0;
    btb_learns      = 1'b1;
    repeat (20) @(posedge clk);
  endtask

  initial begin
    string path;
    int unsigned seed;
    if (!$value$plusargs("cases=%s", path)) path = "dv/tests/cases/idu/idu_decode_cases.txt";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    trace               = $test$plusargs("trace");
    errors              = 0;
    cycle               = 0;
    btb_learns          = 1'b1;
    bubble_percent      = 20;
    stall_percent       = 20;
    flush_request       = 1'b0;
    scalar_mode_next    = 1'b0;
    scalar_mode_now     = 1'b0;
    mispredict_request  = 1'b0;
    fault_flush_pending = 1'b0;
    trap_on_fetch_fault = 1'b0;
    finding3_active     = 1'b0;
    csr_base            = '0;
    csr_base.priv       = PRIV_M;
    csr_base.fs         = 2'd1;
    load_cases(path);
    $display("%0d cases in %0d runs", cases.size(), runs.size());
    if (runs.size() == 0) finish_test(1);

    reset_dut();
    @(posedge clk);
    decode_runs();
    $display("decode runs done at cycle %0d: %0d instructions checked", cycle, checked_insts);
    random_programs();
    $display("random programs done at cycle %0d: %0d instructions checked", cycle, checked_insts);
    latency_test();
    finding3_test();
    $display("%0d instructions in %0d groups (%0d checked against the reference)",
             dispatched_insts, dispatched_groups, checked_insts);
    finish_test(0);
  end

endmodule

// Testbench memory image, ELF loader and commit scoreboard.
package enc_tb_pkg;

  // ==========================================================================
  // MEMORY
  // ==========================================================================
  // Sparse byte store shared by the L2 model and the loader. Bytes never
  // written read as zero, as in the reference simulator.
  logic [7:0] memory [longint unsigned];

  function automatic logic [7:0] mem_read(longint unsigned address);
    if (memory.exists(address)) begin
      return memory[address];
    end
    return 8'h00;
  endfunction

  function automatic void mem_write(longint unsigned address, logic [7:0] value);
    memory[address] = value;
  endfunction

  function automatic longint unsigned mem_read_dword(longint unsigned address);
    longint unsigned value = 0;
    for (int i = 7; i >= 0; i--) begin
      value = (value << 8) | longint'(mem_read(address + longint'(i)));
    end
    return value;
  endfunction

  function automatic void mem_write_dword(longint unsigned address, longint unsigned value);
    for (int i = 0; i < 8; i++) begin
      mem_write(address + longint'(i), value[8*i+:8]);
    end
  endfunction

  // ==========================================================================
  // ELF LOADER
  // ==========================================================================
  localparam int unsigned PT_LOAD    = 1;
  localparam int unsigned SHT_SYMTAB = 2;

  longint unsigned symbols [string];
  byte unsigned    image [$];

  function automatic longint unsigned field(int offset, int bytes);
    longint unsigned value = 0;
    for (int i = bytes - 1; i >= 0; i--) begin
      value = (value << 8) | longint'(image[offset+i]);
    end
    return value;
  endfunction

  function automatic string cstring(int offset);
    string text = "";
    while (offset < image.size() && image[offset] != 0) begin
      text = {text, string'(image[offset])};
      offset++;
    end
    return text;
  endfunction

  // Loads every PT_LOAD segment at its physical address and reads the symbol
  // table. Returns 0 when the file is missing or is not a 64-bit RISC-V ELF.
  function automatic bit load_elf(string path);
    int           fd;
    int           character;
    int           phoff;
    int           phentsize;
    int           phnum;
    int           shoff;
    int           shentsize;
    int           shnum;

    image.delete();
    fd = $fopen(path, "rb");
    if (fd == 0) begin
      $display("ELF: cannot open %s", path);
      return 0;
    end
    character = $fgetc(fd);
    while (character != -1) begin
      image.push_back(byte'(character));
      character = $fgetc(fd);
    end
    $fclose(fd);

    // Header
    if (image.size() < 64 || image[0] != 8'h7f || image[1] != "E" || image[2] != "L"
        || image[3] != "F" || image[4] != 2 || field(18, 2) != 243) begin
      $display("ELF: %s is not a 64-bit RISC-V image", path);
      return 0;
    end
    phoff     = int'(field(32, 8));
    shoff     = int'(field(40, 8));
    phentsize = int'(field(54, 2));
    phnum     = int'(field(56, 2));
    shentsize = int'(field(58, 2));
    shnum     = int'(field(60, 2));

    // Segments
    memory.delete();
    for (int p = 0; p < phnum; p++) begin
      int              base = phoff + p * phentsize;
      int              offset;
      longint unsigned paddr;
      longint unsigned filesz;
      longint unsigned memsz;
      if (field(base, 4) != 64'(PT_LOAD)) begin
        continue;
      end
      offset = int'(field(base + 8, 8));
      paddr  = field(base + 24, 8);
      filesz = field(base + 32, 8);
      memsz  = field(base + 40, 8);
      for (int i = 0; i < int'(memsz); i++) begin
        logic [7:0] value;
        value = 8'h00;
        if (i < int'(filesz)) begin
          value = image[offset+i];
        end
        mem_write(paddr + longint'(i), value);
      end
    end

    // Symbols
    symbols.delete();
    for (int s = 0; s < shnum; s++) begin
      int base = shoff + s * shentsize;
      int table_offset;
      int table_size;
      int strings;
      if (field(base + 4, 4) != 64'(SHT_SYMTAB)) begin
        continue;
      end
      table_offset = int'(field(base + 24, 8));
      table_size   = int'(field(base + 32, 8));
      strings      = int'(field(shoff + int'(field(base + 40, 4)) * shentsize + 24, 8));
      for (int entry = table_offset; entry < table_offset + table_size; entry += 24) begin
        string name = cstring(strings + int'(field(entry, 4)));
        if (name != "") begin
          symbols[name] = field(entry + 8, 8);
        end
      end
    end
    return 1;
  endfunction

  function automatic longint unsigned symbol(string name);
    if (symbols.exists(name)) begin
      return symbols[name];
    end
    return '1;
  endfunction

  // ==========================================================================
  // SCOREBOARD
  // ==========================================================================
  typedef enum int {
    DST_NONE = 0,
    DST_INT  = 1,
    DST_FP   = 2
  } dst_kind_e;

  typedef enum int {
    STORE_NONE   = 0,
    STORE_DRAIN  = 1,
    STORE_IO     = 2,
    STORE_ATOMIC = 3
  } store_kind_e;

  localparam int FLAG_SKIP_VALUE = 1;
  localparam longint unsigned RUN_VIRT = 'h200;  // guest bit of enc_run_mode

  // An I/O write seen on the port
  typedef struct {
    longint unsigned cycle;
    longint unsigned paddr;
    logic [7:0]      mask;
    logic [63:0]     data;
  } io_write_t;

  // One committed instruction of the reference
  typedef struct {
    longint unsigned pc;
    int unsigned     insn;
    int              dst_kind;
    int              dst_idx;
    longint unsigned value;
    int              store_kind;
    longint unsigned addr;
    longint unsigned data;
    int              size;
    int              flags;
  } expect_t;

  /* verilator lint_off DECLFILENAME */
  // The scoreboard class lives beside the memory it reads
  class enc_tb_scoreboard;
    expect_t         trace [$];
    expect_t         stores [$];
    io_write_t       early_io [$];
    int unsigned     position;
    longint unsigned sync_pc;
    longint unsigned tohost;
    bit              synced;
    bit              done;
    longint unsigned exit_value;
    int unsigned     errors;
    int unsigned     commits;
    int unsigned     rtl_commits;
    int unsigned     trap_commits;
    int unsigned     stores_checked;
    int unsigned     io_write_errors;
    longint unsigned sync_cycle;
    longint unsigned end_cycle;
    longint unsigned mark_pc [string];
    longint unsigned mark_cycle [string];
    int unsigned     mark_commits [string];

    // Interrupt handlers of the program, machine and supervisor, outside the
    // reference trace
    longint unsigned irq_vector;
    longint unsigned irq_end;
    longint unsigned irq_epc_pc;
    longint unsigned irq_cause_pc;
    longint unsigned irq_svector;
    longint unsigned irq_send;
    longint unsigned irq_sepc_pc;
    longint unsigned irq_scause_pc;
    longint unsigned irq_on_pc;
    bit              irq_armed;
    int unsigned     irq_taken;
    int unsigned     irq_taken_super;
    int unsigned     irq_commits;
    longint unsigned irq_acks [$];       // mcause or scause read by each handler
    bit              irq_ack_super [$];  // the read was of scause

    // Free regions: code whose path depends on another agent, compared only
    // where it ends
    longint unsigned free_low [string];
    longint unsigned free_high [string];
    int unsigned     free_commits;

    function new();
      position = 0;
      synced   = 0;
      done     = 0;
      errors   = 0;
    endfunction

    function bit load(string path);
      int      fd;
      int      fields;
      expect_t e;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        $display("SCOREBOARD: cannot open trace %s", path);
        return 0;
      end
      trace.delete();
      while (!$feof(fd)) begin
        fields = $fscanf(fd, "%h %h %d %d %h %d %h %h %d %d\n", e.pc, e.insn, e.dst_kind,
                         e.dst_idx, e.value, e.store_kind, e.addr, e.data, e.size, e.flags);
        if (fields == 10) begin
          trace.push_back(e);
        end else if (fields > 0) begin
          $display("SCOREBOARD: unparsed line %0d in %s", trace.size() + 1, path);
          $fclose(fd);
          return 0;
        end else begin
          break;
        end
      end
      $fclose(fd);
      sync_pc = symbol("enc_sync");
      // Guest runs start at the guest entry, whose first trap shows V set
      if (symbol("enc_guest_sync") != '1 && symbol("enc_run_mode") != '1
          && (mem_read_dword(symbol("enc_run_mode")) & RUN_VIRT) != 0) begin
        sync_pc = symbol("enc_guest_sync");
      end
      tohost  = symbol("tohost");
      irq_vector   = symbol("enc_irq_vector");
      irq_end      = symbol("enc_irq_end");
      irq_epc_pc   = symbol("enc_irq_epc");
      irq_cause_pc = symbol("enc_irq_cause");
      irq_on_pc    = symbol("enc_irq_on");
      irq_svector   = symbol("enc_irq_svector");
      irq_send      = symbol("enc_irq_send");
      irq_sepc_pc   = symbol("enc_irq_sepc");
      irq_scause_pc = symbol("enc_irq_scause");
      foreach (symbols[name]) begin
        if (name.len() > 9 && name.substr(0, 8) == "enc_mark_") begin
          mark_pc[name.substr(9, name.len()-1)] = symbols[name];
        end
        if (name.len() > 15 && name.substr(0, 8) == "enc_free_"
            && name.substr(name.len() - 6, name.len() - 1) == "_begin"
            && symbol({name.substr(0, name.len() - 7), "_end"}) != '1) begin
          free_low[name]  = symbols[name];
          free_high[name] = symbol({name.substr(0, name.len() - 7), "_end"});
        end
      end
      return trace.size() != 0;
    endfunction

    // A reset reruns the program, so comparison starts again at enc_sync
    function void restart();
      position = 0;
      synced   = 0;
      stores.delete();
      early_io.delete();
      mark_cycle.delete();
      mark_commits.delete();
      irq_armed = 0;
      irq_acks.delete();
      irq_ack_super.delete();
    endfunction

    function void fail(longint unsigned cycle, string text);
      errors++;
      $display("MISMATCH cycle %0d commit %0d: %s", cycle, commits, text);
    endfunction

    function void commit(longint unsigned cycle, longint unsigned pc, bit dst_valid,
                         bit dst_fp, int dst_idx, logic [63:0] value);
      expect_t e;
      rtl_commits++;
      if (!synced) begin
        if (pc != sync_pc) begin
          return;
        end
        synced     = 1;
        sync_cycle = cycle;
        commits    = 0;
      end
      // Only the first pass counts, as a begin mark may sit on a loop head
      foreach (mark_pc[name]) begin
        if (mark_pc[name] == pc && !mark_cycle.exists(name)) begin
          mark_cycle[name]   = cycle;
          mark_commits[name] = commits;
        end
      end

      // Interrupt handler: its commits are checked here and not against the
      // trace. Slot 0 of the vector takes exceptions and is in the trace.
      if (pc == irq_on_pc) begin
        irq_armed = 1;
      end
      if (in_irq_handler(pc)) begin
        irq_commits++;

        // The return address is the next instruction of the trace, unless
        // that is an exception slot (an interrupt ahead of a faulting
        // instruction) or the interrupt stopped the other handler
        if ((pc == irq_epc_pc || pc == irq_sepc_pc) && position < trace.size()
            && trace[position].pc != irq_vector && trace[position].pc != irq_svector
            && !in_irq_handler(value) && value != trace[position].pc) begin
          fail(cycle, $sformatf("interrupt taken with %s %h, expected the next instruction %h",
                                (pc == irq_sepc_pc) ? "sepc" : "mepc", value,
                                trace[position].pc));
        end
        if (pc == irq_cause_pc || pc == irq_scause_pc) begin
          irq_taken++;
          irq_taken_super += int'(pc == irq_scause_pc);
          irq_acks.push_back(value);
          irq_ack_super.push_back(pc == irq_scause_pc);
        end
        return;
      end

      // A free region is left out on both sides
      foreach (free_low[name]) begin
        if (pc >= free_low[name] && pc < free_high[name]) begin
          while (position < trace.size() && trace[position].pc >= free_low[name]
                 && trace[position].pc < free_high[name]) begin
            position++;
          end
          free_commits++;
          return;
        end
      end

      // The reference stops at the tohost store
      if (position >= trace.size()) begin
        return;
      end
      e = trace[position];

      // An ECALL or EBREAK may be reported by the core before its trap
      if (pc != e.pc) begin
        logic [31:0] insn = {mem_read(pc + 3), mem_read(pc + 2), mem_read(pc + 1), mem_read(pc)};
        if (insn == 32'h0000_0073 || insn == 32'h0010_0073 || insn[15:0] == 16'h9002) begin
          trap_commits++;
          return;
        end
        fail(cycle, $sformatf("pc %h, expected pc %h (insn %h)", pc, e.pc, e.insn));
        return;
      end
      position++;
      commits++;

      // Destination
      if (e.dst_kind != DST_NONE) begin
        if (!dst_valid || dst_fp != (e.dst_kind == DST_FP) || dst_idx != e.dst_idx) begin
          fail(cycle, $sformatf("pc %h: destination %s%0d (valid %0b), expected %s%0d", pc,
                                dst_fp ? "f" : "x", dst_idx, dst_valid,
                                (e.dst_kind == DST_FP) ? "f" : "x", e.dst_idx));
        end else if ((e.flags & FLAG_SKIP_VALUE) == 0 && value !== e.value) begin
          fail(cycle, $sformatf("pc %h: %s%0d = %h, expected %h", pc, dst_fp ? "f" : "x",
                                dst_idx, value, e.value));
        end
      end else if (dst_valid && !(dst_idx == 0 && !dst_fp)) begin
        fail(cycle, $sformatf("pc %h: unexpected destination %s%0d", pc, dst_fp ? "f" : "x",
                              dst_idx));
      end

      if (e.store_kind == STORE_IO && early_io.size() != 0) begin
        io_write_t early = early_io.pop_front();
        check_store(early.cycle, e, 1'b1, early.paddr, early.mask, early.data);
      end else if (e.store_kind == STORE_DRAIN || e.store_kind == STORE_IO) begin
        stores.push_back(e);
      end
    endfunction

    function bit in_irq_handler(longint unsigned pc);
      return (irq_vector != '1 && pc > irq_vector && pc < irq_end)
          || (irq_svector != '1 && pc > irq_svector && pc < irq_send);
    endfunction

    // One doubleword leaving the store queue for the cache or the I/O port.
    // Cache drains keep commit order among themselves, and so do I/O
    // writes. An I/O write goes out at the head before its group
    // completes, so it may come before its commit and waits for it.
    function void store(longint unsigned cycle, bit io, longint unsigned paddr,
                        logic [7:0] mask, logic [63:0] data);
      if (!synced) begin
        return;
      end
      foreach (stores[i]) begin
        if ((stores[i].store_kind == STORE_IO) == io) begin
          expect_t e = stores[i];
          stores.delete(i);
          check_store(cycle, e, io, paddr, mask, data);
          return;
        end
      end
      if (io) begin
        early_io.push_back('{cycle, paddr, mask, data});
        return;
      end
      fail(cycle, $sformatf("store to %h with no committed store left", paddr));
    endfunction

    // An I/O write that the bus refused belongs to a store that traps. It
    // went out before its group completed, so it waits among the early
    // writes, as the last of them.
    function void io_write_error(longint unsigned cycle);
      if (!synced) begin
        return;
      end
      if (early_io.size() == 0) begin
        fail(cycle, "I/O write error with no I/O write waiting for its commit");
        return;
      end
      void'(early_io.pop_back());
      io_write_errors++;
    endfunction

    function void check_store(longint unsigned cycle, expect_t e, bit io,
                              longint unsigned paddr, logic [7:0] mask, logic [63:0] data);
      int          offset;
      logic [7:0]  expected_mask;
      logic [63:0] expected_data;
      stores_checked++;
      offset        = int'(e.addr[2:0]);
      expected_mask = 8'(((1 << e.size) - 1) << offset);
      expected_data = e.data << (8 * offset);
      if ((e.store_kind == STORE_IO) != io || (paddr >> 3) != (e.addr >> 3)) begin
        fail(cycle, $sformatf("%s store to %h, expected %s store to %h (pc %h)",
                              io ? "I/O" : "cache", paddr, (e.store_kind == STORE_IO) ? "I/O"
                              : "cache", e.addr, e.pc));
        return;
      end
      if (mask != expected_mask) begin
        fail(cycle, $sformatf("store to %h mask %b, expected %b (pc %h)", paddr, mask,
                              expected_mask, e.pc));
      end
      for (int i = 0; i < 8; i++) begin
        if (expected_mask[i] && data[8*i+:8] !== expected_data[8*i+:8]) begin
          fail(cycle, $sformatf("store to %h data %h, expected %h under mask %b (pc %h)", paddr,
                                data, expected_data, expected_mask, e.pc));
          break;
        end
      end
      if ((e.addr >> 3) == (tohost >> 3)) begin
        done       = 1;
        exit_value = e.data;
        end_cycle  = cycle;
      end
    endfunction

    function bit passed();
      return errors == 0 && done && exit_value == 1 && position == trace.size()
          && early_io.size() == 0;
    endfunction

    function void report();
      longint unsigned cycles = end_cycle - sync_cycle;
      $display("RESULT commits %0d of %0d, stores %0d, trap reports %0d, errors %0d",
               position, trace.size(), stores_checked, trap_commits, errors);
      if (irq_vector != '1) begin
        $display("RESULT interrupts taken %0d, handler commits %0d", irq_taken, irq_commits);
        $display("RESULT interrupts taken by the supervisor handler %0d", irq_taken_super);
      end
      if (done) begin
        $display("RESULT cycles %0d instructions %0d ipc %0d.%03d", cycles, commits,
                 (cycles == 0) ? 0 : 64'(commits) / cycles,
                 (cycles == 0) ? 0 : ((1000 * commits) / cycles) % 1000);
      end
      foreach (mark_cycle[name]) begin
        string last;
        if (name.len() > 6 && name.substr(name.len() - 6, name.len() - 1) == "_begin") begin
          last = {name.substr(0, name.len() - 7), "_end"};
          if (mark_cycle.exists(last)) begin
            $display("MEASURE %s cycles %0d instructions %0d", name.substr(0, name.len() - 7),
                     mark_cycle[last] - mark_cycle[name],
                     mark_commits[last] - mark_commits[name]);
          end
        end
      end
      if (!done) begin
        $display("RESULT tohost never written");
      end else if (exit_value != 1) begin
        $display("RESULT program failed with code %0d", exit_value >> 1);
      end
      if (stores.size() != 0) begin
        $display("RESULT %0d committed stores never left the store queue", stores.size());
      end
      if (early_io.size() != 0) begin
        $display("RESULT %0d I/O writes never committed, first to %h", early_io.size(),
                 early_io[0].paddr);
      end
      if (io_write_errors != 0) begin
        $display("RESULT %0d I/O writes refused by the bus, dropped", io_write_errors);
      end
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

  enc_tb_scoreboard scoreboard;

endpackage

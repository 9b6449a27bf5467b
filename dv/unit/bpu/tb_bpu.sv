// BTB and PHT training, search chains, redirects, stop, FTQ backpressure and reset against a table model.
module tb_bpu;

  import enc_pkg::*;

  // ==========================================================================
  // SETTINGS
  // ==========================================================================
  localparam int unsigned CYCLES = 40000;
  localparam int unsigned WATCHDOG = CYCLES + 5000;
  localparam int unsigned BRANCHES = 400;
  localparam int unsigned PHASE = 600;
  localparam int unsigned SETTLE = 24;
  localparam int unsigned RESET_AT = 30000;
  localparam int unsigned WALK_CYCLES = 1024;
  localparam logic [63:0] REGION = 64'h8000_0000;
  localparam int unsigned REGION_BYTES = 1 << 16;
  localparam logic [63:0] BOOT_ADDR = 64'h8000_0040;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic          clk;
  logic          rst_n;
  flush_t        gct_flush;
  redirect_t     fxu_redirect;
  idu_redirect_t idu_redirect;
  bp_train_t     train;
  ftq_entry_t    ftq;
  logic          ftq_valid;
  logic          ftq_ready;
  prefetch_t     prefetch;

  enc_bpu u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .boot_addr_i        (BOOT_ADDR),
      .gct_flush_i        (gct_flush),
      .fxu_redirect_i     (fxu_redirect),
      .idu_redirect_i     (idu_redirect),
      .isu_bpu_train_i    (train),
      .bpu_ifu_ftq_o      (ftq),
      .bpu_ifu_ftq_valid_o(ftq_valid),
      .ifu_bpu_ftq_ready_i(ftq_ready),
      .bpu_ifu_prefetch_o (prefetch)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // BRANCH TABLE MODEL
  // ==========================================================================
  typedef struct {
    logic [63:0] pc;
    br_kind_e    kind;
    logic [63:0] target;
    logic [63:0] other_target;  // indirect jumps alternate between two
    logic [63:0] btb_target;
    logic        rvc;
    int          bias;    // percent taken
    logic        known;   // installed in the model BTB
    logic [1:0]  ctr;
  } branch_t;

  branch_t        branch           [BRANCHES];
  logic    [15:0] model_ghist;
  logic    [15:0] model_ghist_next;
  logic    [15:0] arch_ghist;
  int             by_pc            [logic      [63:0]];
  int             per_set          [int];

  // PHT model, same index and tag functions as the hardware
  typedef struct {
    logic       valid;
    logic [7:0] tag;
    logic [3:0] slot;
    logic [1:0] ctr;
  } pht_model_t;

  pht_model_t pht[1024];

  // CTB model
  typedef struct {
    logic        valid;
    logic [7:0]  tag;
    logic [3:0]  slot;
    logic [63:0] target;
  } ctb_model_t;

  ctb_model_t ctb[256];

  function automatic int ctb_index(logic [63:0] pc, logic [15:0] history);
    return int'(pc[12:5] ^ history[7:0]);
  endfunction

  function automatic logic [7:0] ctb_tag(logic [63:0] pc, logic [15:0] history);
    return pc[20:13] ^ history[15:8];
  endfunction

  function automatic logic ctb_hit(int index, logic [15:0] history);
    ctb_model_t row;

    row = ctb[ctb_index(branch[index].pc, history)];
    return (branch[index].kind inside {BRK_JALR, BRK_CALL}) && row.valid
           && row.tag == ctb_tag(branch[index].pc, history) && row.slot == branch[index].pc[4:1];
  endfunction

  // Surprise-table model, one bit per halfword, untagged
  logic sdt[8192];

  // Halfwords of a block that the table calls taken and the BTB does not hold
  function automatic logic [15:0] model_sdt(logic [63:0] pc);
    logic [15:0] bits;
    logic [63:0] probe;

    for (int half = 0; half < 16; half++) begin
      probe = {pc[63:5], 4'(half), 1'b0};
      bits[half] = sdt[probe[13:1]] && !(by_pc.exists(probe) && branch[by_pc[probe]].known);
    end
    return bits;
  endfunction

  function automatic logic [63:0] model_target(int index, logic [15:0] history);
    if (ctb_hit(index, history)) begin
      return ctb[ctb_index(branch[index].pc, history)].target;
    end
    return branch[index].btb_target;
  endfunction

  function automatic int pht_index(logic [63:0] pc, logic [15:0] history);
    return int'(pc[14:5] ^ history[9:0]);
  endfunction

  function automatic logic [7:0] pht_tag(logic [63:0] pc, logic [15:0] history);
    return pc[22:15] ^ history[15:8];
  endfunction

  // Direction of a known branch searched with the given block history
  function automatic logic model_taken(int index, logic [15:0] history);
    pht_model_t row;

    if (branch[index].kind != BRK_COND) begin
      return 1'b1;
    end
    row = pht[pht_index(branch[index].pc, history)];
    if (row.valid && row.tag == pht_tag(branch[index].pc, history)
        && row.slot == branch[index].pc[4:1]) begin
      return row.ctr[1];
    end
    return branch[index].ctr[1];
  endfunction

  function automatic logic [63:0] block_end(logic [63:0] pc);
    return {pc[63:5], 5'b0} + 64'd32;
  endfunction

  task automatic make_program();
    logic [63:0] pc;
    int          set;

    by_pc.delete();
    per_set.delete();
    for (int index = 0; index < BRANCHES; index++) begin
      do begin
        pc  = REGION + 64'(2 * $urandom_range(0, REGION_BYTES / 2 - 1));
        set = int'(pc[14:5]);
      end while (by_pc.exists(
          pc
      ) || (per_set.exists(
          set
      ) && per_set[set] >= 4));
      by_pc[pc] = index;
      per_set[set] = per_set.exists(set) ? per_set[set] + 1 : 1;
      branch[index].pc = pc;
      unique case ($urandom_range(0, 11))
        0, 1: branch[index].kind = BRK_JAL;
        2: branch[index].kind = BRK_CALL;
        3: branch[index].kind = BRK_RET;
        4: branch[index].kind = BRK_JALR;
        default: branch[index].kind = BRK_COND;
      endcase
      branch[index].target = REGION + 64'(2 * $urandom_range(0, REGION_BYTES / 2 - 1));
      branch[index].rvc = 1'($urandom_range(0, 1));
      branch[index].other_target = (branch[index].kind == BRK_JALR)
          ? REGION + 64'(2 * $urandom_range(0, REGION_BYTES / 2 - 1)) : branch[index].target;
      branch[index].btb_target = branch[index].target;
      branch[index].bias = (branch[index].kind != BRK_COND) ? 100 :
          int'($urandom_range(0, 2)) * 45 + 5;
      branch[index].known = 1'b0;
      branch[index].ctr = '0;
    end
  endtask

  // Same rules as the hardware's training: saturating counters, install on
  // taken, PHT counters moved on a hit and entries taken on a mispredict
  task automatic model_train(int index, logic taken, logic trained, bp_meta_t meta,
                             logic mispredict, logic [63:0] target);
    int         row;
    logic [1:0] counter;

    if (trained && branch[index].kind == BRK_COND) begin
      arch_ghist = {meta.ghist[14:0], taken};
      row = pht_index(branch[index].pc, meta.ghist);
      if (meta.pht_hit && meta.pht_slot == branch[index].pc[4:1]) begin
        counter = meta.pht_ctr;
        if (taken && counter != 2'b11) begin
          counter++;
        end else if (!taken && counter != 2'b00) begin
          counter--;
        end
        if (counter != meta.pht_ctr) begin
          pht[row] = '{1'b1, pht_tag(branch[index].pc, meta.ghist), branch[index].pc[4:1], counter};
        end
      end else if (mispredict) begin
        pht[row] = '{1'b1, pht_tag(branch[index].pc, meta.ghist), branch[index].pc[4:1],
                     taken ? 2'b10 : 2'b01};
      end
    end
    if (trained && branch[index].known && mispredict && taken
        && branch[index].kind inside {BRK_JALR, BRK_CALL}) begin
      ctb[ctb_index(branch[index].pc, meta.ghist)] = '{1'b1, ctb_tag(branch[index].pc, meta.ghist),
                                                       branch[index].pc[4:1], target};
    end
    // The BTB skips updates of jumps it predicted right
    if (taken && (!branch[index].known || mispredict || branch[index].kind == BRK_COND)) begin
      branch[index].btb_target = target;
    end
    if (branch[index].known) begin
      if (branch[index].kind == BRK_COND) begin
        counter = branch[index].ctr;
        if (taken && branch[index].ctr != 2'b11) begin
          branch[index].ctr++;
        end else if (!taken && branch[index].ctr != 2'b00) begin
          branch[index].ctr--;
        end
        if (branch[index].ctr[1] != counter[1]) begin
          sdt[branch[index].pc[13:1]] = branch[index].ctr[1];
        end
      end else begin
        branch[index].ctr = 2'b11;
      end
    end else if (taken) begin
      branch[index].known = 1'b1;
      branch[index].ctr   = (branch[index].kind == BRK_COND) ? 2'b10 : 2'b11;
      if (branch[index].kind == BRK_COND) begin
        sdt[branch[index].pc[13:1]] = 1'b1;
      end
    end
  endtask

  // Prediction for a search at pc: the first two known branches at or after it
  function automatic ftq_entry_t model_predict(logic [63:0] pc);
    ftq_entry_t        entry;
    int                found   [2];
    int                count;
    int                chosen;
    logic              taken;
    logic       [63:0] probe;
    logic       [15:0] history;

    count = 0;
    found = '{-1, -1};
    probe = pc;
    while (probe < block_end(
        pc
    ) && count < 2) begin
      if (by_pc.exists(probe) && branch[by_pc[probe]].known) begin
        found[count] = by_pc[probe];
        count++;
      end
      probe += 64'd2;
    end

    entry          = '0;
    entry.start_pc = pc;
    chosen         = found[0];
    taken          = 1'b0;
    if (count > 0) begin
      taken = model_taken(found[0], model_ghist);
      if (!taken && count > 1) begin
        chosen = found[1];
        taken  = model_taken(found[1], model_ghist);
      end
      entry.br_pc        = branch[chosen].pc;
      entry.br_kind      = branch[chosen].kind;
      entry.meta.btb_hit = 1'b1;
      entry.meta.btb_ctr = branch[chosen].ctr;
    end
    // Block history, then the history after the block
    history = model_ghist;
    entry.meta.ghist = history;
    if (count > 1 && chosen == found[1] && branch[found[0]].kind == BRK_COND) begin
      history = {history[14:0], 1'b0};
    end
    if (count > 0 && branch[chosen].kind == BRK_COND) begin
      history = {history[14:0], taken};
    end
    model_ghist_next = history;

    entry.taken = taken;
    entry.end_pc = taken ? entry.br_pc + (branch[chosen].rvc ? 64'd2 : 64'd4) : block_end(pc);
    entry.target = taken ? model_target(chosen, model_ghist) : block_end(pc);
    entry.meta.ctb_hit = taken && ctb_hit(chosen, model_ghist);
    return entry;
  endfunction

  // ==========================================================================
  // CHECKS
  // ==========================================================================
  int          cycle;
  int          errors;
  int          entries;
  int          checked;
  int          taken_checked;
  logic [63:0] expect_pc;
  logic        expect_valid;
  logic [ 3:0] expect_idx;
  logic        idx_known;
  logic        content_check;
  logic        stopped;
  int          latency_probe;
  int          latency_checks;
  int          stops;
  int          pht_hits;
  int          ctb_hits;
  int          sdt_blocks;

  // Return stack mirror
  // Follows the linked stack through the entries the IFU takes. Pushes of
  // entries that a redirect flushed are never seen, so a redirect forgets
  // everything but what its checkpoint restores, and a pop through an unknown
  // link leaves the top unknown until the next redirect.
  logic [63:0] ras_addr       [16];
  logic        ras_addr_known [16];
  logic [ 3:0] ras_prev       [16];
  logic        ras_prev_known [16];
  logic [ 3:0] ras_top;
  logic [ 3:0] ras_alloc;
  logic        ras_top_known;
  int          returns_checked;

  task automatic ras_forget();
    for (int i = 0; i < 16; i++) begin
      ras_addr_known[i] = 1'b0;
      ras_prev_known[i] = 1'b0;
    end
    ras_top_known = 1'b0;
  endtask

  // A mispredict or decode redirect here carries zero metadata
  task automatic ras_restore_zero();
    ras_forget();
    ras_top           = '0;
    ras_alloc         = '0;
    ras_addr[0]       = '0;
    ras_addr_known[0] = 1'b1;
    ras_top_known     = 1'b1;
  endtask

  task automatic ras_follow(ftq_entry_t entry);
    if (!entry.taken) begin
      return;
    end
    if (entry.br_kind == BRK_CALL) begin
      ras_addr[ras_alloc]       = entry.end_pc;
      ras_addr_known[ras_alloc] = 1'b1;
      ras_prev[ras_alloc]       = ras_top;
      ras_prev_known[ras_alloc] = ras_top_known;
      ras_top                   = ras_alloc;
      ras_top_known             = 1'b1;
      ras_alloc++;
    end else if (entry.br_kind == BRK_RET) begin
      if (ras_top_known && ras_addr_known[ras_top]) begin
        returns_checked++;
        if (entry.target != ras_addr[ras_top]) begin
          $error("cycle %0d: return at %h predicted to %h, stack holds %h", cycle, entry.br_pc,
                 entry.target, ras_addr[ras_top]);
          errors++;
        end
      end
      if (ras_top_known && ras_prev_known[ras_top]) begin
        ras_top = ras_prev[ras_top];
      end else begin
        ras_top_known = 1'b0;
      end
    end
  endtask

  task automatic check_entry(ftq_entry_t entry);
    ftq_entry_t model;

    entries++;
    if (stopped) begin
      $error("cycle %0d: FTQ entry while fetch is stopped", cycle);
      errors++;
    end
    if (expect_valid && entry.start_pc != expect_pc) begin
      $error("cycle %0d: entry starts at %h, chain expects %h", cycle, entry.start_pc, expect_pc);
      errors++;
    end
    if (idx_known && entry.ftq_idx != expect_idx) begin
      $error("cycle %0d: FTQ index %0d, expected %0d", cycle, entry.ftq_idx, expect_idx);
      errors++;
    end
    if (entry.taken ? ((entry.end_pc != entry.br_pc + 64'd4 && entry.end_pc != entry.br_pc + 64'd2)
                       || entry.br_pc < entry.start_pc
                       || entry.br_pc >= block_end(
            entry.start_pc
        )) : (entry.end_pc != block_end(
            entry.start_pc
        ))) begin
      $error("cycle %0d: entry %h..%h taken %0b branch %h is malformed", cycle, entry.start_pc,
             entry.end_pc, entry.taken, entry.br_pc);
      errors++;
    end
    if (content_check) begin
      model = model_predict(entry.start_pc);
      checked++;
      if (entry.meta.pht_hit) begin
        pht_hits++;
      end
      if (entry.meta.ctb_hit) begin
        ctb_hits++;
      end
      if (entry.sdt_taken != '0) begin
        sdt_blocks++;
      end
      if (model.taken) begin
        taken_checked++;
      end
      // A return's target comes from the stack and is checked by the mirror
      if (model.br_kind == BRK_RET) begin
        model.target = entry.target;
      end
      if (entry.taken != model.taken || entry.end_pc != model.end_pc || entry.target != model.target
          || entry.meta.btb_hit != model.meta.btb_hit || entry.meta.ghist != model.meta.ghist
          || entry.meta.ctb_hit != model.meta.ctb_hit || entry.sdt_taken != model_sdt(entry.start_pc)
          || (model.meta.btb_hit && (entry.br_pc != model.br_pc || entry.br_kind != model.br_kind
                                     || entry.meta.btb_ctr != model.meta.btb_ctr))) begin
        $error(
            "cycle %0d: at %h predicted taken %0b branch %h target %h ctr %0d history %h, model taken %0b branch %h target %h ctr %0d history %h",
            cycle, entry.start_pc, entry.taken, entry.br_pc, entry.target, entry.meta.btb_ctr,
            entry.meta.ghist, model.taken, model.br_pc, model.target, model.meta.btb_ctr,
            model.meta.ghist);
        errors++;
      end
      model_ghist = model_ghist_next;
    end
    ras_follow(entry);
    expect_pc    = entry.taken ? entry.target : entry.end_pc;
    expect_valid = 1'b1;
    expect_idx   = entry.ftq_idx + 1'b1;
    idx_known    = 1'b1;
  endtask

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  int   last_train;
  int   phase_start;
  logic training;
  logic accepted;
  int   trains;
  int   installs;
  logic in_reset;
  int   reset_release;

  task automatic clear_inputs();
    gct_flush    = '0;
    fxu_redirect = '0;
    idu_redirect = '0;
    train        = '0;
  endtask

  task automatic fire_redirect(int kind, logic [63:0] pc, logic stop);
    unique case (kind)
      0: begin
        gct_flush.valid = 1'b1;
        gct_flush.pc    = pc;
      end
      1: begin
        fxu_redirect.valid  = 1'b1;
        fxu_redirect.target = pc;
      end
      default: begin
        idu_redirect.valid = 1'b1;
        idu_redirect.pc    = pc;
        idu_redirect.stop  = stop;
      end
    endcase
    expect_pc     = pc;
    expect_valid  = 1'b1;
    expect_idx    = '0;
    idx_known     = 1'b1;
    // Only a decode redirect can stop fetch
    stopped       = stop && (kind == 2);
    content_check = !training && (cycle - last_train > int'(SETTLE)) && !stopped;
    // A GCT flush takes the committed history, and the other redirects carry none here
    model_ghist   = (kind == 0) ? arch_ghist : 16'h0;
    if (kind == 0) begin
      ras_forget();
    end else begin
      ras_restore_zero();
    end
    latency_probe = content_check ? cycle : -1;
  endtask

  // A completed branch with the metadata its prediction would have carried:
  // block history zero or random, and the PHT entry at that history
  task automatic make_train(int index, logic taken);
    logic       [15:0] history;
    pht_model_t        row;

    history = ($urandom_range(0, 1) == 0) ? 16'h0 : 16'($urandom());
    row = pht[pht_index(branch[index].pc, history)];
    train.valid         = 1'b1;
    train.pc            = branch[index].pc;
    train.kind          = branch[index].kind;
    train.rvc           = branch[index].rvc;
    train.taken         = taken;
    train.target        = (branch[index].kind == BRK_JALR && $urandom_range(0, 1) == 0)
                          ? branch[index].other_target : branch[index].target;
    train.meta.ghist    = history;
    train.meta.btb_hit  = branch[index].known;
    train.meta.btb_ctr  = branch[index].ctr;
    train.meta.pht_hit  = row.valid && row.tag == pht_tag(branch[index].pc, history);
    train.meta.pht_slot = row.slot;
    train.meta.pht_ctr  = row.ctr;
    train.mispredict    = !branch[index].known ? taken : (model_taken(index, history) != taken)
                          || (taken && model_target(index, history) != train.target);
  endtask

  function automatic logic [63:0] random_start();
    logic [63:0] pc;

    if ($urandom_range(0, 1) == 0) begin
      pc = branch[$urandom_range(0, BRANCHES-1)].pc;
      return {pc[63:5], 5'b0};
    end
    return REGION + 64'(2 * $urandom_range(0, REGION_BYTES / 2 - 1));
  endfunction

  initial begin
    int   index;
    logic taken;
    logic train_again;

    cycle          = 0;
    train_again    = 1'b0;
    model_ghist    = '0;
    arch_ghist     = '0;
    errors         = 0;
    entries        = 0;
    checked        = 0;
    taken_checked  = 0;
    trains         = 0;
    installs       = 0;
    stops          = 0;
    pht_hits       = 0;
    ctb_hits       = 0;
    sdt_blocks     = 0;
    latency_checks = 0;
    latency_probe  = -1;
    last_train     = 0;
    training       = 1'b1;
    phase_start    = 0;
    accepted       = 1'b0;
    stopped        = 1'b0;
    content_check  = 1'b0;
    expect_valid   = 1'b1;
    expect_pc      = BOOT_ADDR;
    expect_idx     = '0;
    idx_known      = 1'b1;
    make_program();
    ras_restore_zero();
    returns_checked = 0;
    foreach (pht[row]) begin
      pht[row] = '{1'b0, 8'h0, 4'h0, 2'b00};
    end
    foreach (ctb[row]) begin
      ctb[row].valid = 1'b0;
    end
    foreach (sdt[row]) begin
      sdt[row] = 1'b0;
    end
    clear_inputs();
    ftq_ready     = 1'b0;
    rst_n         = 1'b0;
    in_reset      = 1'b1;
    reset_release = 3;

    while (cycle < CYCLES) begin
      @(negedge clk);
      cycle++;
      clear_inputs();

      // RESET
      if (cycle == reset_release) begin
        rst_n    = 1'b1;
        in_reset = 1'b0;
      end
      if (cycle == RESET_AT) begin
        rst_n         = 1'b0;
        in_reset      = 1'b1;
        reset_release = cycle + 3;
        arch_ghist    = '0;
        // The BTB is cleared by the walk, so the model starts empty again
        for (int entry = 0; entry < BRANCHES; entry++) begin
          branch[entry].known = 1'b0;
        end
        foreach (pht[row]) begin
          pht[row] = '{1'b0, 8'h0, 4'h0, 2'b00};
        end
        foreach (ctb[row]) begin
          ctb[row].valid = 1'b0;
        end
        foreach (sdt[row]) begin
          sdt[row] = 1'b0;
        end
        ras_restore_zero();
        expect_pc     = BOOT_ADDR;
        expect_valid  = 1'b1;
        expect_idx    = '0;
        stopped       = 1'b0;
        content_check = 1'b0;
        latency_probe = -1;
        training      = 1'b1;
        phase_start   = cycle + int'(WALK_CYCLES);
      end
      if (in_reset) begin
        ftq_ready = 1'b0;
        continue;
      end

      // PHASES
      // Training and checking alternate, so every check sees settled tables
      if (cycle > phase_start + int'(PHASE) && cycle > int'(WALK_CYCLES) + 10) begin
        training    = !training;
        // Entries searched from here on may see updates in flight
        content_check = 1'b0;
        phase_start = cycle;
        if (!training) begin
          last_train = cycle;
        end
      end

      if (training && cycle > reset_release + int'(WALK_CYCLES)) begin
        if (cycle % 4 == 0) begin
          train_again = ($urandom_range(0, 2) == 0);
          index = int'($urandom_range(0, BRANCHES - 1));
          taken = ($urandom_range(0, 99) < branch[index].bias);
          if (branch[index].kind inside {BRK_JAL, BRK_CALL} && !branch[index].known && $urandom_range(
                  0, 1
              ) == 0) begin
            // Surprise JAL found at decode: installed and fetch restarts at its target
            fire_redirect(2, branch[index].target, 1'b0);
            idu_redirect.br_pc   = branch[index].pc;
            idu_redirect.br_kind = branch[index].kind;
            idu_redirect.taken   = 1'b1;
            idu_redirect.rvc     = branch[index].rvc;
            // The install replays the call's push after the restore
            if (branch[index].kind == BRK_CALL) begin
              ras_addr[0]       = branch[index].pc + (branch[index].rvc ? 64'd2 : 64'd4);
              ras_prev[0]       = '0;
              ras_prev_known[0] = 1'b1;
              ras_alloc         = 4'd1;
            end
            installs++;
          end else begin
            make_train(index, taken);
            trains++;
          end
          model_train(index, taken, train.valid, train.meta, train.mispredict,
                      train.valid ? train.target : branch[index].target);
          last_train = cycle;
        end else if (cycle % 4 == 1 && train_again) begin
          // A second update of the same set while the first is still in flight
          taken              = ($urandom_range(0, 99) < branch[index].bias);
          make_train(index, taken);
          trains++;
          model_train(index, taken, train.valid, train.meta, train.mispredict,
                      train.valid ? train.target : branch[index].target);
          last_train = cycle;
        end else if ($urandom_range(0, 59) == 0) begin
          if ($urandom_range(0, 3) == 0) begin
            fire_redirect(2, random_start(), 1'b1);
          end else begin
            fire_redirect(int'($urandom_range(0, 2)), random_start(), 1'b0);
          end
        end
      end else if (!training) begin
        if (cycle == last_train + int'(SETTLE) + 1 || $urandom_range(0, 39) == 0) begin
          fire_redirect(int'($urandom_range(0, 2)), random_start(), 1'b0);
        end
      end
      if (stopped && $urandom_range(0, 19) == 0) begin
        stops++;
        fire_redirect(0, random_start(), 1'b0);
      end

      // Long stretches of backpressure fill the FTQ
      ftq_ready = ((cycle / 300) % 4 == 3) ? 1'b0 : ($urandom_range(0, 99) < 80);
      if (latency_probe >= 0) begin
        ftq_ready = 1'b1;
      end

      // HANDSHAKE
      #1;
      if (gct_flush.valid || fxu_redirect.valid || idu_redirect.valid) begin
        if (ftq_valid) begin
          $error("cycle %0d: FTQ valid in a redirect cycle", cycle);
          errors++;
        end
      end else if (ftq_valid && ftq_ready) begin
        if (latency_probe >= 0) begin
          latency_checks++;
          if (cycle - latency_probe != 2) begin
            $error("cycle %0d: first entry %0d cycles after the redirect", cycle,
                   cycle - latency_probe);
            errors++;
          end
          latency_probe = -1;
        end
        check_entry(ftq);
      end
      if (latency_probe >= 0 && cycle - latency_probe > 2) begin
        $error("cycle %0d: no FTQ entry 2 cycles after the redirect", cycle);
        errors++;
        latency_probe = -1;
      end
      if (cycle == reset_release + int'(WALK_CYCLES) - 2 && entries > 0 && cycle < RESET_AT) begin
        $error("cycle %0d: FTQ entry before the BTB walk ended", cycle);
        errors++;
      end
    end

    // SUMMARY
    $display(
        "entries %0d, checked %0d (taken %0d, PHT hits %0d, CTB hits %0d, surprise bits in %0d), returns checked %0d, trains %0d, installs %0d, stops %0d, latency checks %0d",
        entries, checked, taken_checked, pht_hits, ctb_hits, sdt_blocks, returns_checked, trains, installs,
        stops, latency_checks);
    if (checked < 2000 || taken_checked < 300 || latency_checks < 20 || stops < 5 || installs < 10
        || pht_hits < 100 || ctb_hits < 20 || sdt_blocks < 100 || returns_checked < 50) begin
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
  // WATCHDOG
  // ==========================================================================
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED (watchdog)");
    $finish;
  end

endmodule

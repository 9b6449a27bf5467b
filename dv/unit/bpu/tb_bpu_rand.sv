// Random branch streams, training and redirects at every stage against the predictor model.
module tb_bpu_rand;

  import enc_pkg::*;
  import enc_bpu_model_pkg::*;

  // ==========================================================================
  // SETTINGS
  // ==========================================================================
  localparam int unsigned PHASES = 300;
  localparam int unsigned BRANCHES = 640;
  localparam vaddr_t REGION = 64'h0000_0013_8000_0000;
  localparam int unsigned REGION_BYTES = 1 << 16;
  localparam vaddr_t BOOT_ADDR = REGION + 64'h100;
  localparam vaddr_t ALIAS = 64'h1 << 37;  // above the BTB tag, so the branches hit there too
  localparam vaddr_t ALIAS_HIGH = 64'hffff_ff80_0000_0000;  // the same in the upper half
  localparam int unsigned WALK_LIMIT = 1100;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned HISTORIES = 4;
  localparam int unsigned HOT_SETS = 48;  // sets that overflow the four ways
  localparam int unsigned RECENT = 8;
  localparam int unsigned PRINT_LIMIT = 40;
  localparam int unsigned SETTLE = 16;  // cycles for a train to reach every table
  localparam int unsigned SEARCH_LAG = FTQ_DEPTH + 2;  // entries taken before a search can go out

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
  // BRANCH TABLE
  // ==========================================================================
  typedef struct {
    vaddr_t   pc;
    br_kind_e kind;
    logic     rvc;
    bit       direct;     // JAL or direct call, installed at decode
    vaddr_t   target[3];
    int       bias;       // percent taken
  } branch_t;

  branch_t branches[BRANCHES];
  int branch_at[vaddr_t];
  logic [GHIST_W-1:0] history_pool[HISTORIES];
  bp_meta_t seen_meta[vaddr_t];  // block metadata a branch was last predicted with
  enc_bpu_model model;

  function automatic vaddr_t random_pc();
    return REGION + vaddr_t'({$urandom_range(REGION_BYTES / 2 - 1), 1'b0});
  endfunction

  function automatic logic [GHIST_W-1:0] pick_history();
    if ($urandom_range(3) == 0) return GHIST_W'($urandom);
    return history_pool[$urandom_range(HISTORIES-1)];
  endfunction

  // Most targets land on or just before an earlier branch, so paths chain
  function automatic vaddr_t random_target(int i);
    vaddr_t pc;
    if (i == 0 || $urandom_range(9) < 3) return random_pc();
    pc = branches[$urandom_range(i-1)].pc;
    case ($urandom_range(
        2
    ))
      0: return {pc[63:5], 5'b0};
      1: return pc;
      default: return (pc[4:1] >= 2) ? pc - 64'd4 : pc;
    endcase
  endfunction

  function automatic bit slot_free(vaddr_t pc);
    return !(branch_at.exists(pc) || branch_at.exists(pc - 2) || branch_at.exists(pc + 2));
  endfunction

  // Branches come in groups of up to three to a block and at most six to a
  // BTB set. A quarter of the groups go to a few hot sets, so that installs
  // there need a victim.
  function automatic void build_branches();
    int     per_set [int];
    int     pick;
    int     group;
    int     i;
    int     hot_sets[HOT_SETS];
    vaddr_t block;
    vaddr_t pc;
    foreach (history_pool[h]) history_pool[h] = (h == 0) ? '0 : GHIST_W'($urandom);
    i = 0;
    foreach (hot_sets[h]) hot_sets[h] = $urandom_range(1023);
    while (i < BRANCHES) begin
      block = {random_pc() [63:5], 5'b0};
      if ($urandom_range(3) == 0)
        block = {block[63:15], 10'(hot_sets[$urandom_range(HOT_SETS-1)]), 5'b0};
      if (per_set.exists(int'(block[14:5])) && per_set[int'(block[14:5])] >= 4) continue;
      group = $urandom_range(3, 1);
      for (int g = 0; g < group && i < BRANCHES; g++) begin
        pc = block + vaddr_t'({$urandom_range(15), 1'b0});
        if (!slot_free(pc)) continue;
        per_set[int'(pc[14:5])] = per_set.exists(int'(pc[14:5])) ? per_set[int'(pc[14:5])] + 1 : 1;
        branch_at[pc]           = i;
        branches[i].pc          = pc;
        branches[i].rvc         = ($urandom_range(9) < 3);
        branches[i].direct      = 1'b0;
        pick                    = $urandom_range(99);
        if (pick < 55) branches[i].kind = BRK_COND;
        else if (pick < 63) begin
          branches[i].kind   = BRK_JAL;
          branches[i].direct = 1'b1;
        end else if (pick < 75) begin
          branches[i].kind   = BRK_CALL;
          branches[i].direct = ($urandom_range(1) == 0);
        end else if (pick < 86) branches[i].kind = BRK_RET;
        else branches[i].kind = BRK_JALR;
        foreach (branches[i].target[t]) branches[i].target[t] = random_target(i);
        case ($urandom_range(
            4
        ))
          0: branches[i].bias = 0;
          1: branches[i].bias = 10;
          2: branches[i].bias = 50;
          3: branches[i].bias = 90;
          default: branches[i].bias = 100;
        endcase
        i++;
      end
    end
  endfunction

  // ==========================================================================
  // CYCLE DRIVER
  // ==========================================================================
  flush_t next_gct;
  redirect_t next_fxu;
  idu_redirect_t next_idu;
  bp_train_t next_train;
  logic next_ready;

  int cycle;
  bit verbose;
  int phase;
  int errors;
  int printed;

  // Stream state since the last redirect
  int redirect_cycle;
  bit stopped;
  bit walking;
  bit desynced;
  bit first_seen;
  int checked_in_stream;
  logic [FTQ_IDX_W-1:0] expect_idx;
  ftq_entry_t recent[RECENT];
  int recent_count;
  vaddr_t start_pcs[$];
  int seen_branches[$];
  bit probe_blocks[vaddr_t];  // blocks of sets whose content the model is unsure of
  vaddr_t hints_seen[$];  // prefetch hints not yet matched to an entry
  vaddr_t hints_owed[$];  // taken entries whose hint must come next cycle
  int owed_cycle[$];
  model_pred_t queued[$];  // entries predicted before a train, still in the FTQ
  int taken_cycles[$];  // when the last entries of the stream were taken
  ftq_entry_t held_entry;
  bit held;
  int walk_start;
  logic [GHIST_W-1:0] start_histories[$];

  // Closing counts
  int n_entries;
  int n_taken;
  int n_cond_first;
  int n_pht_used;
  int n_ctb_hits;
  int n_sdt_bits;
  int n_returns_checked;
  int n_returns_unknown;
  int n_calls;
  int n_skipped;
  int n_trains;
  int n_installs;
  int n_redirects[3];
  int n_stops;
  int n_collisions;
  int n_latency;
  int n_ras_resync;
  int n_hints;
  int n_killed_hints;
  int n_resets;
  int n_held;
  int n_full_trains;
  int n_alias;
  int n_live_trains;
  int n_live_checked;
  int n_flush_after_train;
  int n_live_before;
  int n_uncertain;
  int n_probes;

  task automatic report_error(string what);
    errors++;
    if (printed < PRINT_LIMIT) begin
      $display("ERROR phase %0d cycle %0d: %s", phase, cycle, what);
      printed++;
    end
  endtask

  task automatic step();
    @(negedge clk);
    gct_flush    = next_gct;
    fxu_redirect = next_fxu;
    idu_redirect = next_idu;
    train        = next_train;
    ftq_ready    = next_ready;
    next_gct     = '0;
    next_fxu     = '0;
    next_idu     = '0;
    next_train   = '0;
    #1;
    observe();
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step();
  endtask

  // ==========================================================================
  // CHECKS
  // ==========================================================================
  function automatic string field(string name, logic [63:0] seen, logic [63:0] expected);
    if (seen === expected) return "";
    return $sformatf(" %s expected %0h seen %0h;", name, expected, seen);
  endfunction

  function automatic string entry_diff(ftq_entry_t e, model_pred_t p);
    string diff;
    diff = "";
    diff = {diff, field("start_pc", e.start_pc, p.start_pc)};
    diff = {diff, field("ftq_idx", 64'(e.ftq_idx), 64'(expect_idx))};
    diff = {diff, field("end_pc", e.end_pc, p.end_pc)};
    diff = {diff, field("taken", 64'(e.taken), 64'(p.taken))};
    diff = {diff, field("br_kind", 64'(e.br_kind), 64'(p.br_kind))};
    if (p.br_kind != BRK_NONE) diff = {diff, field("br_pc", e.br_pc, p.br_pc)};
    if (p.target_known) diff = {diff, field("target", e.target, p.target)};
    diff = {
      diff, field("sdt_taken", 64'(e.sdt_taken & p.sdt_known), 64'(p.sdt_taken & p.sdt_known))
    };
    diff = {diff, field("meta.ghist", 64'(e.meta.ghist), 64'(p.ghist))};
    diff = {diff, field("meta.cond_first", 64'(e.meta.cond_first), 64'(p.cond_first))};
    if (p.cond_first)
      diff = {
        diff, field("meta.cond_first_slot", 64'(e.meta.cond_first_slot), 64'(p.cond_first_slot))
      };
    diff = {diff, field("meta.btb_hit", 64'(e.meta.btb_hit), 64'(p.btb_hit))};
    if (p.btb_hit) begin
      diff = {diff, field("meta.btb_way", 64'(e.meta.btb_way), 64'(p.btb_way))};
      diff = {diff, field("meta.btb_ctr", 64'(e.meta.btb_ctr), 64'(p.btb_ctr))};
    end
    diff = {diff, field("meta.pht_hit", 64'(e.meta.pht_hit), 64'(p.pht_hit))};
    if (p.pht_hit) begin
      diff = {diff, field("meta.pht_slot", 64'(e.meta.pht_slot), 64'(p.pht_slot))};
      diff = {diff, field("meta.pht_ctr", 64'(e.meta.pht_ctr), 64'(p.pht_ctr))};
    end
    diff = {diff, field("meta.ctb_hit", 64'(e.meta.ctb_hit), 64'(p.ctb_hit))};
    if (p.ras_ptrs_known) begin
      diff = {diff, field("meta.ras_ptr", 64'(e.meta.ras_ptr), 64'(p.ras_ptr))};
      diff = {diff, field("meta.ras_alloc", 64'(e.meta.ras_alloc), 64'(p.ras_alloc))};
    end
    if (p.ras_top_known) diff = {diff, field("meta.ras_top", e.meta.ras_top, p.ras_top)};
    diff = {diff, field("meta.sdt_taken", 64'(e.meta.sdt_taken), 64'(0))};

    return diff;
  endfunction

  // Tries every content the search's BTB set can have and every prefix of
  // the pending changes of each table, and keeps what the matches prove
  function automatic bit predict_any(ftq_entry_t e, output model_pred_t match);
    int          applied  [TABLES];
    int          floor    [TABLES];
    bit          keep     [     $];
    model_pred_t p;
    bit          matched;
    bit          this_one;
    matched = 1'b0;
    foreach (floor[t]) floor[t] = model.pending[t].size();
    for (int k = 0; k < model.candidate_count(model.next_pc); k++) begin
      model.select_candidate(model.next_pc, k);
      this_one = 1'b0;
      for (int b = 0; b <= model.pending[TABLE_BTB].size(); b++)
      for (int h = 0; h <= model.pending[TABLE_PHT].size(); h++)
      for (int c = 0; c <= model.pending[TABLE_CTB].size(); c++) begin
        applied = '{b, h, c};
        p = model.predict_with(applied);
        if (entry_diff(e, p) == "") begin
          if (!matched) match = p;
          matched  = 1'b1;
          this_one = 1'b1;
          foreach (floor[t]) if (applied[t] < floor[t]) floor[t] = applied[t];
        end
      end
      keep.push_back(this_one);
    end
    if (!matched) begin
      model.select_candidate(model.next_pc, 0);
      return 1'b0;
    end
    if (keep.size() > 1) n_uncertain++;
    model.keep_candidates(model.next_pc, keep);
    if (model.any_pending() && entry_diff(e, model.predict()) != "") n_live_before++;
    foreach (floor[t]) model.retire(model_table_e'(t), floor[t]);
    if (model.any_pending()) n_live_checked++;
    return 1'b1;
  endfunction

  task automatic show_set(vaddr_t pc);
    for (int k = 0; k < model.candidate_count(pc); k++) begin
      model.select_candidate(pc, k);
      for (int w = 0; w < BTB_WAYS; w++)
      $display(
          "SET %0h content %0d way %0d: valid %0d tag %0h slot %0h %s ctr %0d",
          pc[14:5],
          k,
          w,
          model.btb[pc[14:5]][w].valid,
          model.btb[pc[14:5]][w].tag,
          model.btb[pc[14:5]][w].slot,
          model.btb[pc[14:5]][w].kind.name(),
          model.btb[pc[14:5]][w].ctr
      );
    end
    model.select_candidate(pc, 0);
  endtask

  task automatic check_entry(ftq_entry_t e);
    model_pred_t p;
    string       diff;

    if (desynced) begin
      n_skipped++;
      return;
    end
    if (queued.size() > 0) begin
      p = queued.pop_front();
    end else begin
      if (!model.ras_ptrs_known) begin
        model.ras_resync(e.meta);
        n_ras_resync++;
      end
      if (taken_cycles.size() >= SEARCH_LAG) model.retire_older_than(taken_cycles[0] - SETTLE);
      if (model.candidate_count(model.next_pc) == 1 && !model.any_pending()) p = model.predict();
      else if (!predict_any(e, p)) p = model.predict();
    end

    diff = entry_diff(e, p);

    if (diff != "") begin
      report_error($sformatf(
                   {
                     "entry %0d after redirect at %0d, start %0h, %s at %0h%s, ras top %0d alloc ",
                     "%0d:%s"
                   },
                   checked_in_stream,
                   redirect_cycle,
                   p.start_pc,
                   p.br_kind.name(),
                   p.br_pc,
                   p.ctb_hit ? " from the CTB" : "",
                   p.ras_ptr,
                   p.ras_alloc,
                   diff
                   ));
      if (verbose) show_set(p.start_pc);
      desynced = 1'b1;
      return;
    end

    // Counts
    n_entries++;
    if (p.start_pc[63:32] != REGION[63:32]) n_alias++;
    if (p.taken) n_taken++;
    if (p.cond_first) n_cond_first++;
    if (p.pht_hit && p.br_kind == BRK_COND && p.pht_slot == p.br_pc[4:1]) n_pht_used++;
    if (p.ctb_hit) n_ctb_hits++;
    if (p.sdt_taken != '0) n_sdt_bits++;
    if (p.taken && p.br_kind == BRK_CALL) n_calls++;
    if (p.taken && p.br_kind == BRK_RET) begin
      if (p.target_known) n_returns_checked++;
      else n_returns_unknown++;
    end

    if (verbose)
      $display(
          "ENTRY cycle %0d start %0h %s at %0h taken %0d target %0h ras %0d/%0d",
          cycle,
          e.start_pc,
          e.br_kind.name(),
          e.br_pc,
          e.taken,
          e.target,
          e.meta.ras_ptr,
          e.meta.ras_alloc
      );
    if (p.br_kind != BRK_NONE) begin
      seen_meta[p.br_pc] = e.meta;
      if (branch_at.exists(p.br_pc)) begin
        seen_branches.push_back(branch_at[p.br_pc]);
        if (seen_branches.size() > 64) void'(seen_branches.pop_front());
      end
    end
    if (p.cond_first) begin
      seen_meta[{p.start_pc[63:5], p.cond_first_slot, 1'b0}]            = e.meta;
      seen_meta[{p.start_pc[63:5], p.cond_first_slot, 1'b0}].cond_first = 1'b0;
    end
    if (!p.target_known) p.target = e.target;
    if (p.queued) begin
      finish_entry(e, p);
      return;
    end
    if (p.taken && p.target[63:6] != p.br_pc[63:6]) begin
      if (hints_seen.size() > 0) match_hint(p.target, hints_seen.pop_front());
      else begin
        hints_owed.push_back(p.target);
        owed_cycle.push_back(cycle + 1);
      end
    end
    model.advance(p);
    finish_entry(e, p);
  endtask

  task automatic finish_entry(ftq_entry_t e, model_pred_t p);
    if (p.taken && p.target[63:6] != p.br_pc[63:6] && p.queued) begin
      if (hints_seen.size() > 0) match_hint(p.target, hints_seen.pop_front());
      else report_error($sformatf("no prefetch hint for the queued entry to %0h", p.target));
    end
    taken_cycles.push_back(cycle);
    if (taken_cycles.size() > SEARCH_LAG) void'(taken_cycles.pop_front());
    recent[recent_count%RECENT] = e;
    recent_count++;
    checked_in_stream++;
    expect_idx++;
  endtask

  task automatic match_hint(vaddr_t expected, vaddr_t seen);
    if (seen != expected)
      report_error($sformatf(
                   "prefetch hint after redirect at %0d expected %0h seen %0h",
                   redirect_cycle,
                   expected,
                   seen
                   ));
    else n_hints++;
  endtask

  // Hints of the stream since the last redirect. A hint in the redirect cycle
  // belongs to an entry written before it, and one a cycle later to the entry
  // the redirect killed in B2.
  task automatic observe_hints();
    if (prefetch.valid && !walking) begin
      if (cycle == redirect_cycle + 1) n_killed_hints++;
      else if (cycle > redirect_cycle + 1) begin
        if (stopped) report_error($sformatf("prefetch hint %0h after a stop", prefetch.addr));
        else if (!desynced) hints_seen.push_back(prefetch.addr);
      end
    end
    while (hints_owed.size() > 0 && hints_seen.size() > 0) begin
      match_hint(hints_owed.pop_front(), hints_seen.pop_front());
      void'(owed_cycle.pop_front());
    end
    if (owed_cycle.size() > 0 && owed_cycle[0] <= cycle) begin
      report_error($sformatf("no prefetch hint for the taken entry to %0h", hints_owed[0]));
      hints_owed.delete();
      owed_cycle.delete();
    end
  endtask

  // An offer that was not taken stays, unchanged, until a redirect
  task automatic observe_hold(bit redirect);
    if (held && !redirect) begin
      if (!ftq_valid || ftq !== held_entry) report_error("FTQ offer changed before it was taken");
      else n_held++;
    end
    held       = ftq_valid && !ftq_ready && !redirect && !walking;
    held_entry = ftq;
  endtask

  // Applies the redirect that wins this cycle to the model
  task automatic take_redirect();
    int written;
    written = cycle - redirect_cycle - 2 - checked_in_stream - queued.size();
    queued.delete();
    taken_cycles.delete();
    if (stopped || written < 0) written = 0;
    model.unseen_limit = (written > UNSEEN_DEPTH) ? UNSEEN_DEPTH : written;
    if (desynced) model.forget_all();
    if ((gct_flush.valid + fxu_redirect.valid + idu_redirect.valid) > 1) n_collisions++;

    if (gct_flush.valid) begin
      model.flush(gct_flush.pc);
      stopped = 1'b0;
      n_redirects[0]++;
    end else if (fxu_redirect.valid) begin
      model.repair(fxu_redirect.target, fxu_redirect.meta, fxu_redirect.br_pc, fxu_redirect.br_kind,
                   fxu_redirect.taken, fxu_redirect.rvc);
      stopped = 1'b0;
      n_redirects[1]++;
    end else begin
      model.repair(idu_redirect.pc, idu_redirect.meta, idu_redirect.br_pc, idu_redirect.br_kind,
                   idu_redirect.taken, idu_redirect.rvc);
      model.decode_install(idu_redirect);
      stopped = idu_redirect.stop;
      if (stopped) n_stops++;
      n_redirects[2]++;
    end
    model.retire_older_than(cycle - SETTLE);
    hints_seen.delete();
    hints_owed.delete();
    owed_cycle.delete();
    redirect_cycle    = cycle;
    desynced          = 1'b0;
    first_seen        = 1'b0;
    checked_in_stream = 0;
    expect_idx        = '0;
  endtask

  task automatic observe();
    bit redirect;
    cycle++;
    model.now = cycle;
    redirect  = gct_flush.valid || fxu_redirect.valid || idu_redirect.valid;

    if (train.valid) begin
      if (model.candidate_count(train.pc) > 1 || model.btb_free_way(train.pc) < 0)
        probe_blocks[{train.pc[63:15], 15'b0}|vaddr_t'({train.pc[14:5], 5'b0})] = 1'b1;
      if (verbose)
        $display(
            $sformatf(
                {
                  "TRAIN cycle %0d pc %0h %s taken %0d target %0h mispredict %0d ",
                  "btb_hit %0d ctr %0d ",
                  "ghist %0h ctb_hit %0d pht %0d/%0h/%0d"
                },
                cycle,
                train.pc,
                train.kind.name(),
                train.taken,
                train.target,
                train.mispredict,
                train.meta.btb_hit,
                train.meta.btb_ctr,
                train.meta.ghist,
                train.meta.ctb_hit,
                train.meta.pht_hit,
                train.meta.pht_slot,
                train.meta.pht_ctr
            )
        );
      model.train(train);
      n_trains++;
    end

    observe_hints();
    observe_hold(redirect);

    if (redirect) begin
      if (verbose)
        $display(
            $sformatf(
                {
                  "REDIRECT cycle %0d gct %0d %0h fxu %0d %0h %s %0h taken %0d rvc %0d ",
                  "idu %0d %0h %s ",
                  "%0h stop %0d ras %0d/%0d"
                },
                cycle,
                gct_flush.valid,
                gct_flush.pc,
                fxu_redirect.valid,
                fxu_redirect.target,
                fxu_redirect.br_kind.name(),
                fxu_redirect.br_pc,
                fxu_redirect.taken,
                fxu_redirect.rvc,
                idu_redirect.valid,
                idu_redirect.pc,
                idu_redirect.br_kind.name(),
                idu_redirect.br_pc,
                idu_redirect.stop,
                fxu_redirect.meta.ras_ptr,
                fxu_redirect.meta.ras_alloc
            )
        );
      take_redirect();
      return;
    end

    if (walking) begin
      if (ftq_valid) begin
        walking        = 1'b0;
        redirect_cycle = cycle - 2;
        first_seen     = 1'b1;
        if (cycle - walk_start < 1024)
          report_error($sformatf("entry offered %0d cycles after reset", cycle - walk_start));
      end else begin
        if (cycle - walk_start > WALK_LIMIT) begin
          report_error("no entry after the reset walk");
          walking = 1'b0;
        end
        return;
      end
    end

    // Redirect latency and stop
    if (stopped && ftq_valid) report_error("entry offered after a stop");
    if (!stopped && !first_seen) begin
      if (cycle == redirect_cycle + 1 && ftq_valid)
        report_error("entry offered one cycle after a redirect");
      if (cycle == redirect_cycle + 2) begin
        if (!ftq_valid) report_error("no entry two cycles after a redirect");
        else n_latency++;
        first_seen = 1'b1;
      end
    end

    if (ftq_valid && ftq_ready && !stopped) check_entry(ftq);
  endtask

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  function automatic bp_meta_t random_meta();
    bp_meta_t meta;
    meta                 = '0;
    meta.ghist           = pick_history();
    meta.ras_ptr         = RAS_PTR_W'($urandom);
    meta.ras_alloc       = RAS_PTR_W'($urandom);
    meta.ras_top         = random_pc();
    meta.cond_first      = ($urandom_range(3) == 0);
    meta.cond_first_slot = 4'($urandom);
    return meta;
  endfunction

  function automatic br_kind_e random_kind(bit allow_install);
    br_kind_e kinds[$];
    kinds = '{BRK_NONE, BRK_COND, BRK_RET, BRK_JALR};
    if (allow_install) begin
      kinds.push_back(BRK_JAL);
      kinds.push_back(BRK_CALL);
    end
    return kinds[$urandom_range(kinds.size()-1)];
  endfunction

  // A mispredict or decode redirect, from an entry taken recently or made up
  task automatic make_redirect(output vaddr_t restart, output bp_meta_t meta, output vaddr_t br_pc,
                               output br_kind_e kind, output logic taken, output logic rvc,
                               input bit allow_install);
    ftq_entry_t e;
    if (recent_count > 0 && $urandom_range(9) < 7) begin
      e     = recent[$urandom_range((recent_count<RECENT?recent_count : RECENT)-1)];
      meta  = e.meta;
      br_pc = (e.br_kind == BRK_NONE) ? e.start_pc : e.br_pc;
      kind  = e.br_kind;
      if (!allow_install && (kind == BRK_JAL || kind == BRK_CALL)) kind = BRK_JALR;
      taken = (kind == BRK_COND) ? !e.taken : 1'b1;
      rvc   = branch_at.exists(br_pc) ? branches[branch_at[br_pc]].rvc : 1'($urandom);
      if (kind == BRK_COND && !taken) restart = link_address(br_pc, rvc);
      else if (branch_at.exists(br_pc))
        restart = branches[branch_at[br_pc]].target[$urandom_range(2)];
      else restart = random_pc();
    end else begin
      meta    = random_meta();
      br_pc   = random_pc();
      kind    = random_kind(allow_install);
      taken   = (kind == BRK_COND) ? 1'($urandom) : 1'b1;
      rvc     = 1'($urandom);
      restart = random_pc();
    end
  endtask

  task automatic queue_fxu();
    vaddr_t   restart;
    bp_meta_t meta;
    vaddr_t   br_pc;
    br_kind_e kind;
    logic     taken;
    logic     rvc;
    make_redirect(restart, meta, br_pc, kind, taken, rvc, 1'b1);
    next_fxu = '{
        valid: 1'b1,
        gct: '0,
        slot: '0,
        bq_id: '0,
        lq_id: '0,
        sq_id: '0,
        target: restart,
        br_pc: br_pc,
        br_kind: kind,
        taken: taken,
        meta: meta,
        rvc: rvc
    };
  endtask

  task automatic queue_idu(bit stop);
    vaddr_t   restart;
    bp_meta_t meta;
    vaddr_t   br_pc;
    br_kind_e kind;
    logic     taken;
    logic     rvc;
    make_redirect(restart, meta, br_pc, kind, taken, rvc, 1'b0);
    next_idu = '{
        valid: 1'b1,
        pc: restart,
        stop: stop,
        br_pc: br_pc,
        br_kind: kind,
        taken: taken,
        meta: meta,
        rvc: rvc
    };
  endtask

  task automatic queue_gct(vaddr_t restart);
    next_gct = '{valid: 1'b1, kind: FLUSH_REFETCH, pc: restart, scalar: 1'b0};
  endtask

  // Train metadata as the model would have predicted the branch
  function automatic bp_train_t make_train(int i);
    bp_train_t  t;
    branch_t    b;
    int         way;
    model_pht_t pht_entry;
    model_ctb_t ctb_entry;
    logic       predicted;
    vaddr_t     predicted_target;
    logic       pht_own;

    b        = branches[i];
    t        = '0;
    t.valid  = 1'b1;
    t.pc     = b.pc;
    t.kind   = b.kind;
    t.rvc    = b.rvc;
    t.taken  = (b.kind == BRK_COND) ? ($urandom_range(99) < b.bias) : 1'b1;
    t.target = (b.kind == BRK_COND) ? b.target[0] : b.target[$urandom_range(2)];
    if (seen_meta.exists(b.pc) && $urandom_range(9) < 6) begin
      t.meta.ghist           = seen_meta[b.pc].ghist;
      t.meta.cond_first      = seen_meta[b.pc].cond_first;
      t.meta.cond_first_slot = seen_meta[b.pc].cond_first_slot;
    end else begin
      t.meta.ghist           = pick_history();
      t.meta.cond_first      = (b.pc[4:1] != 0) && ($urandom_range(3) == 0);
      t.meta.cond_first_slot = t.meta.cond_first ? 4'($urandom_range(int'(b.pc[4:1]) - 1)) : '0;
    end

    way = model.btb_find(b.pc);
    if (way >= 0) begin
      t.meta.btb_hit   = 1'b1;
      t.meta.btb_way   = BTB_WAY_W'(way);
      t.meta.btb_ctr   = model.btb[b.pc[14:5]][way].ctr;
      predicted_target = {b.pc[63:32], model.btb[b.pc[14:5]][way].target, 1'b0};
    end else begin
      // The bit may have changed since the block was fetched
      t.meta.sdt_taken = model.sdt[b.pc[13:5]][b.pc[4:1]] || ($urandom_range(3) == 0);
    end

    pht_entry       = model.pht[pht_index(b.pc, t.meta.ghist)];
    t.meta.pht_hit  = pht_entry.valid && pht_entry.tag == pht_tag(b.pc, t.meta.ghist);
    t.meta.pht_slot = pht_entry.slot;
    t.meta.pht_ctr  = pht_entry.ctr;
    if ($urandom_range(4) == 0) t.meta.pht_ctr = 2'($urandom);  // read before a later update
    pht_own   = t.meta.pht_hit && t.meta.pht_slot == b.pc[4:1];

    ctb_entry = model.ctb[ctb_index(b.pc, t.meta.ghist)];
    if (t.meta.btb_hit && (b.kind == BRK_JALR || b.kind == BRK_CALL) && ctb_entry.valid &&
        ctb_entry.tag == ctb_tag(
            b.pc, t.meta.ghist
        ) && ctb_entry.slot == b.pc[4:1]) begin
      t.meta.ctb_hit   = 1'b1;
      predicted_target = {b.pc[63:32], ctb_entry.target, 1'b0};
    end

    case (b.kind)
      BRK_COND: begin
        predicted = pht_own ? t.meta.pht_ctr[1] : t.meta.btb_hit ? t.meta.btb_ctr[1] :
                    t.meta.sdt_taken;
        t.mispredict = (predicted != t.taken);
      end
      BRK_RET: t.mispredict = !t.meta.btb_hit || ($urandom_range(4) == 0);
      default: t.mispredict = !t.meta.btb_hit || (predicted_target != t.target);
    endcase
    return t;
  endfunction

  task automatic queue_install(int i);
    bp_meta_t meta;
    meta = random_meta();
    next_idu = '{
        valid: 1'b1,
        pc: branches[i].target[0],
        stop: 1'b0,
        br_pc: branches[i].pc,
        br_kind: branches[i].kind,
        taken: 1'b1,
        meta: meta,
        rvc: branches[i].rvc
    };
    n_installs++;
  endtask

  // Searches both blocks of every set the model is unsure of, from the
  // block start and from its middle, so that the entries prune the contents
  task automatic probe_phase();
    vaddr_t block;
    next_ready = 1'b1;
    foreach (probe_blocks[b]) begin
      for (int half = 0; half < 2; half++) begin
        for (int other = 0; other < 2; other++) begin
          block = b ^ (other ? vaddr_t'(1 << 15) : '0);
          queue_fxu();
          next_fxu.target = block + (half ? 64'd16 : 64'd0);
          step();
          idle(4);
          n_probes++;
        end
      end
    end
    probe_blocks.delete();
  endtask

  // Trains and decode installs while the BPU is stopped, so the update
  // queues drain and the model can apply each at once.
  task automatic training_phase();
    int i;
    queue_idu(1'b1);
    step();
    repeat ($urandom_range(
        60, 20
    )) begin
      if (seen_branches.size() > 0 && $urandom_range(9) < 7)
        i = seen_branches[$urandom_range(seen_branches.size()-1)];
      else i = $urandom_range(BRANCHES - 1);
      // Half the trains of a set the model is unsure of are left out, so the
      // probes can settle it. The others carry metadata that may be stale.
      if (model.candidate_count(branches[i].pc) > 1 && $urandom_range(1) == 0) continue;
      if (branches[i].direct) begin
        queue_install(i);
        step();
        queue_idu(1'b1);  // kill the search before it writes
        step();
      end else begin
        next_train = make_train(i);
        step();
        if ($urandom_range(2) == 0) begin
          next_train = make_train(i);
          step();
        end
      end
      idle($urandom_range(8, 4));
    end
    idle(40);
  endtask

  // Fills the FTQ, predicts what it holds from the tables as they are, then
  // trains while no search can go out. Entries after the queued ones must
  // come from the trained tables.
  task automatic train_under_full_ftq();
    model_pred_t p;
    int          i;
    // A restart after a taken branch costs up to three cycles an entry
    next_ready = 1'b0;
    idle(3 * FTQ_DEPTH + 8);
    if (stopped || desynced || walking || !first_seen) return;
    for (int n = 0; n < FTQ_DEPTH; n++) begin
      if (!model.ras_ptrs_known || model.candidate_count(model.next_pc) > 1) return;
      p = model.predict();
      if (!p.target_known) return;
      p.queued = 1'b1;
      queued.push_back(p);
      model.advance(p);
    end
    repeat ($urandom_range(
        12, 4
    )) begin
      if (seen_branches.size() > 0 && $urandom_range(9) < 8)
        i = seen_branches[$urandom_range(seen_branches.size()-1)];
      else i = $urandom_range(BRANCHES - 1);
      if (branches[i].direct || model.candidate_count(branches[i].pc) > 1) continue;
      next_train = make_train(i);
      step();
      n_full_trains++;
      idle($urandom_range(8, 4));
    end
    idle(40);
  endtask

  function automatic vaddr_t check_start();
    case ($urandom_range(
        9
    ))
      0: return ALIAS ^ branch_start();
      1: return ALIAS_HIGH ^ branch_start();
      default: return branch_start();
    endcase
  endfunction

  function automatic vaddr_t branch_start();
    int i;
    if (start_pcs.size() > 0 && $urandom_range(1) == 0)
      return start_pcs[$urandom_range(start_pcs.size()-1)];
    i = $urandom_range(BRANCHES - 1);
    case ($urandom_range(
        3
    ))
      0: return {branches[i].pc[63:5], 5'b0};
      1: return branches[i].pc;
      2: return branches[i].target[0];
      default: return random_pc();
    endcase
  endfunction

  // Runs the predictor with backpressure and redirects it at random points
  task automatic check_phase();
    int                   length;
    int                   ready_mode;
    int                   run;
    int                   pick;
    int                   follow_up;
    int                   full_train_at;
    bit                   live;
    int                   next_live;
    bit                   flush_next;
    vaddr_t               start;
    logic   [GHIST_W-1:0] history;

    start   = check_start();
    history = pick_history();
    if (start_pcs.size() > 0 && $urandom_range(1) == 0) begin
      pick    = $urandom_range(start_pcs.size() - 1);
      start   = start_pcs[pick];
      history = start_histories[pick];
    end else begin
      start_pcs.push_back(start);
      start_histories.push_back(history);
      if (start_pcs.size() > 8) begin
        void'(start_pcs.pop_front());
        void'(start_histories.pop_front());
      end
    end
    pick = $urandom_range(9);
    if (pick < 2) queue_gct(start);
    else if (pick < 7) begin
      queue_fxu();
      next_fxu.target = start;
      next_fxu.meta.ghist = history;
      next_fxu.meta.cond_first = 1'b0;
      next_fxu.br_kind = BRK_JALR;
    end else begin
      queue_idu(1'b0);
      next_idu.pc = start;
      next_idu.meta.ghist = history;
      next_idu.meta.cond_first = 1'b0;
      next_idu.br_kind = BRK_JALR;
    end
    ready_mode          = $urandom_range(2);
    run                 = 0;
    follow_up           = 0;
    full_train_at       = ($urandom_range(2) == 0) ? $urandom_range(60, 10) : -1;
    live                = (full_train_at < 0) && ($urandom_range(1) == 0);
    next_live           = $urandom_range(30, 5);
    flush_next          = 1'b0;
    model.record_deltas = live;
    length              = $urandom_range(400, 120);
    for (int c = 0; c < length; c++) begin
      case (ready_mode)
        0: next_ready = 1'b1;
        1: next_ready = ($urandom_range(9) < 7);
        default: begin
          if (run == 0) begin
            next_ready = !next_ready;
            run = next_ready ? $urandom_range(30, 1) : $urandom_range(40, 1);
          end
          run--;
        end
      endcase

      if (flush_next) begin
        queue_gct(check_start());
        flush_next = 1'b0;
        n_flush_after_train++;
      end else if (live && c < length - SETTLE && c >= next_live) begin
        queue_live_train();
        flush_next = next_train.valid && next_train.kind == BRK_COND && ($urandom_range(3) == 0);
        next_live  = c + $urandom_range(50, 20);
      end
      if (c == full_train_at && !next_gct.valid) begin
        train_under_full_ftq();
        ready_mode = 0;
      end else if (c > 0 && !next_gct.valid && $urandom_range(99) < 3) begin
        // Keep GCT flushes out of train cycles, whose order is undefined
        pick = $urandom_range(9);
        if (pick < 2 && !next_train.valid) queue_gct(check_start());
        else if (pick < 6) queue_fxu();
        else queue_idu($urandom_range(5) == 0);
        if ($urandom_range(5) == 0) queue_fxu();
        if ($urandom_range(5) == 0) queue_idu(1'b0);
        follow_up = ($urandom_range(9) < 3) ? $urandom_range(3, 1) : 0;
      end else if (follow_up > 0 && --follow_up == 0) begin
        queue_fxu();
      end else if (stopped && $urandom_range(9) == 0) begin
        queue_fxu();
      end
      step();
    end
    model.record_deltas = 1'b0;
  endtask

  // A train while the BPU predicts, left out when it would write the SDT,
  // whose update may wait or be dropped while searches run
  task automatic queue_live_train();
    int        i;
    bp_train_t t;
    if (seen_branches.size() == 0) return;
    i = seen_branches[$urandom_range(seen_branches.size()-1)];
    if (branches[i].direct) return;
    t = make_train(i);
    if (!model.train_is_simple(t)) return;
    next_train = t;
    n_live_trains++;
  endtask

  // Drops reset in the middle of a stream and starts over from the boot address
  task automatic reset_in_traffic();
    next_ready = 1'b1;
    idle($urandom_range(80, 10));
    @(negedge clk);
    rst_n        = 1'b0;
    gct_flush    = '0;
    fxu_redirect = '0;
    idu_redirect = '0;
    train        = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model.reset(BOOT_ADDR);
    walking           = 1'b1;
    walk_start        = cycle;
    stopped           = 1'b0;
    desynced          = 1'b0;
    held              = 1'b0;
    checked_in_stream = 0;
    expect_idx        = '0;
    hints_seen.delete();
    hints_owed.delete();
    owed_cycle.delete();
    n_resets++;
    while (walking) step();
    idle(40);
  endtask

  // ==========================================================================
  // MAIN
  // ==========================================================================
  initial begin
    model = new();
    if (!$value$plusargs("verbose=%d", verbose)) verbose = 1'b0;
    next_gct     = '0;
    next_fxu     = '0;
    next_idu     = '0;
    next_train   = '0;
    next_ready   = 1'b1;
    gct_flush    = '0;
    fxu_redirect = '0;
    idu_redirect = '0;
    train        = '0;
    ftq_ready    = 1'b0;
    rst_n        = 1'b0;
    walking      = 1'b1;
    expect_idx   = '0;
    build_branches();
    model.reset(BOOT_ADDR);
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;

    // Boot stream over empty tables
    while (walking) step();
    idle(60);

    for (phase = 1; phase <= PHASES; phase++) begin
      training_phase();
      probe_phase();
      check_phase();
      if (phase == PHASES / 2) reset_in_traffic();
    end

    $display("cycles %0d", cycle);
    $display(
        $sformatf(
            {"entries %0d checked (taken %0d, second branch %0d, PHT used %0d, CTB hits %0d, SDT ",
             "bits %0d, calls %0d), returns %0d checked and %0d unknown, %0d skipped after a ",
             "mismatch"}, n_entries, n_taken, n_cond_first, n_pht_used, n_ctb_hits, n_sdt_bits,
              n_calls, n_returns_checked, n_returns_unknown, n_skipped));
    $display("prefetch hints matched %0d, hints of killed entries %0d, offers held %0d, resets %0d",
             n_hints, n_killed_hints, n_held, n_resets);
    $display($sformatf({"trains under a full FTQ %0d, entries in the alias region %0d, ",
                        "live trains %0d, entries ",
                        "checked against pending changes %0d (%0d from a table before a train), ",
                        "flushes a cycle ", "after a train %0d"}, n_full_trains, n_alias,
                         n_live_trains, n_live_checked, n_live_before, n_flush_after_train));
    $display(
        $sformatf(
            {"trains %0d, installs %0d, flushes %0d, mispredicts %0d, decode redirects %0d (stops ",
             "%0d), same-cycle redirects %0d, latency checks %0d, stack resyncs %0d, surprise ",
             "installs %0d"}, n_trains, n_installs, n_redirects[0], n_redirects[1], n_redirects[2],
              n_stops, n_collisions, n_latency, n_ras_resync, model.surprise_installs));
    $display(
        $sformatf(
            {"installs into a full set %0d, entries checked against several set contents %0d, ",
             "contents dropped %0d, probes %0d"}, model.replacements, n_uncertain,
              model.candidates_dropped, n_probes));
    if (errors == 0 && n_entries > 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule

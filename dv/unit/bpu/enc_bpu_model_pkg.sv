// Transaction-level model of the predictor tables, return stack and history.
package enc_bpu_model_pkg;

  import enc_pkg::*;

  // ==========================================================================
  // GEOMETRY
  // ==========================================================================
  localparam int unsigned BTB_SETS = 1024;
  localparam int unsigned BTB_WAYS = 4;
  localparam int unsigned PHT_ENTRIES = 1024;
  localparam int unsigned CTB_ENTRIES = 256;
  localparam int unsigned SDT_ROWS = 512;
  localparam int unsigned UNSEEN_DEPTH = FTQ_DEPTH + 2;  // entries a redirect can flush unseen
  localparam int unsigned MAX_CANDIDATES = 256;

  // ==========================================================================
  // TABLE ENTRIES
  // ==========================================================================
  typedef struct packed {
    logic        valid;
    logic [21:0] tag;
    logic [3:0]  slot;
    br_kind_e    kind;
    logic        rvc;
    logic [1:0]  ctr;
    logic [30:0] target;
  } model_btb_t;

  typedef model_btb_t [BTB_WAYS-1:0] model_set_t;

  typedef struct packed {
    logic       valid;
    logic [7:0] tag;
    logic [3:0] slot;
    logic [1:0] ctr;
  } model_pht_t;

  typedef struct packed {
    logic        valid;
    logic [7:0]  tag;
    logic [3:0]  slot;
    logic [30:0] target;
  } model_ctb_t;

  // Contents a redirect may have overwritten unseen are marked unknown
  typedef struct packed {
    logic                 addr_known;
    logic                 prev_known;
    vaddr_t               addr;
    logic [RAS_PTR_W-1:0] prev;
  } model_ras_t;

  // A train's change to one BTB set, PHT entry or CTB entry, which the design
  // may not have applied yet when a live search reads it
  typedef enum int {
    TABLE_BTB,
    TABLE_PHT,
    TABLE_CTB
  } model_table_e;
  localparam int unsigned TABLES = 3;

  typedef struct {
    int         index;
    model_btb_t old_set[BTB_WAYS];
    model_btb_t new_set[BTB_WAYS];
    model_pht_t old_pht;
    model_pht_t new_pht;
    model_ctb_t old_ctb;
    model_ctb_t new_ctb;
    int         cycle;
  } model_delta_t;

  // One predicted FTQ entry and what the model could know of it
  typedef struct packed {
    vaddr_t               start_pc;
    vaddr_t               end_pc;
    logic                 taken;
    vaddr_t               br_pc;
    br_kind_e             br_kind;
    logic                 br_rvc;
    vaddr_t               target;
    logic                 target_known;
    logic [15:0]          sdt_taken;
    logic [15:0]          sdt_known;        // bits the model can tell
    logic [GHIST_W-1:0]   ghist;
    logic                 cond_first;
    logic [3:0]           cond_first_slot;
    logic                 btb_hit;
    logic [BTB_WAY_W-1:0] btb_way;
    logic [1:0]           btb_ctr;
    logic                 pht_hit;
    logic [3:0]           pht_slot;
    logic [1:0]           pht_ctr;
    logic                 ctb_hit;
    logic                 ras_ptrs_known;
    logic [RAS_PTR_W-1:0] ras_ptr;
    logic [RAS_PTR_W-1:0] ras_alloc;
    logic                 ras_top_known;
    vaddr_t               ras_top;
    logic                 queued;
  } model_pred_t;

  // ==========================================================================
  // HELPERS
  // ==========================================================================
  function automatic logic [1:0] counter_step(logic [1:0] ctr, logic taken);
    if (taken) return (ctr == 2'd3) ? ctr : ctr + 2'd1;
    return (ctr == 2'd0) ? ctr : ctr - 2'd1;
  endfunction

  function automatic vaddr_t link_address(vaddr_t br_pc, logic rvc);
    return br_pc + (rvc ? 64'd2 : 64'd4);
  endfunction

  function automatic logic [GHIST_W-1:0] history_shift(logic [GHIST_W-1:0] hist, logic bit_in);
    return {hist[GHIST_W-2:0], bit_in};
  endfunction

  // Repair rule shared by mispredicts, decode redirects and the committed history
  function automatic logic [GHIST_W-1:0] history_repair(bp_meta_t meta, vaddr_t br_pc,
                                                        br_kind_e kind, logic taken);
    logic [GHIST_W-1:0] hist;
    hist = meta.ghist;
    if (meta.cond_first && (br_pc[4:1] > meta.cond_first_slot)) hist = history_shift(hist, 1'b0);
    if (kind == BRK_COND) hist = history_shift(hist, taken);
    return hist;
  endfunction

  function automatic logic [9:0] pht_index(vaddr_t pc, logic [GHIST_W-1:0] hist);
    return pc[14:5] ^ hist[9:0];
  endfunction

  function automatic logic [7:0] pht_tag(vaddr_t pc, logic [GHIST_W-1:0] hist);
    return pc[22:15] ^ hist[15:8];
  endfunction

  function automatic logic [7:0] ctb_index(vaddr_t pc, logic [GHIST_W-1:0] hist);
    return pc[12:5] ^ hist[7:0];
  endfunction

  function automatic logic [7:0] ctb_tag(vaddr_t pc, logic [GHIST_W-1:0] hist);
    return pc[20:13] ^ hist[15:8];
  endfunction

  // ==========================================================================
  // MODEL
  // ==========================================================================
  class enc_bpu_model;

    model_btb_t                   btb                [   BTB_SETS] [BTB_WAYS];
    model_pht_t                   pht                [PHT_ENTRIES];
    model_ctb_t                   ctb                [CTB_ENTRIES];
    logic         [         15:0] sdt                [   SDT_ROWS];
    logic         [         15:0] sdt_unknown        [   SDT_ROWS];

    // A set whose victim the model cannot know holds every content it can
    // have, the first of them also in btb
    model_set_t                   candidates[int]                  [       $];
    model_ras_t                   ras                [  RAS_DEPTH];
    logic         [RAS_PTR_W-1:0] ras_top_ptr;
    logic         [RAS_PTR_W-1:0] ras_alloc_ptr;
    logic                         ras_ptrs_known;
    logic         [  GHIST_W-1:0] spec_history;
    logic         [  GHIST_W-1:0] commit_history;
    vaddr_t                       next_pc;

    // Entries the design may have written behind the last checked one,
    // set by the testbench before each redirect
    int                           unseen_limit                                 = UNSEEN_DEPTH;

    // Changes of live trains, oldest first, per table
    bit                           record_deltas                                = 1'b0;
    int                           now;
    model_delta_t                 pending            [     TABLES] [       $];

    // Counters for the closing summary
    int                           surprise_installs;
    int                           replacements;
    int                           candidates_dropped;

    function new();
      reset(64'h0);
    endfunction

    // RESET
    function void reset(vaddr_t boot_addr);
      foreach (btb[s, w]) btb[s][w] = '0;
      foreach (pht[i]) pht[i] = '0;
      foreach (ctb[i]) ctb[i] = '0;
      foreach (sdt[i]) sdt[i] = '0;
      foreach (sdt_unknown[i]) sdt_unknown[i] = '0;
      candidates.delete();
      foreach (ras[i]) ras[i] = '0;
      ras_top_ptr    = '0;
      ras_alloc_ptr  = '0;
      ras_ptrs_known = 1'b0;
      spec_history   = '0;
      commit_history = '0;
      next_pc        = boot_addr;
      foreach (pending[t]) pending[t].delete();
      surprise_installs = 0;
      replacements = 0;
      candidates_dropped = 0;
    endfunction

    // BTB LOOKUP
    function int btb_find(vaddr_t pc);
      for (int w = 0; w < BTB_WAYS; w++) begin
        if (btb[pc[14:5]][w].valid && btb[pc[14:5]][w].tag == pc[36:15] &&
            btb[pc[14:5]][w].slot == pc[4:1])
          return w;
      end
      return -1;
    endfunction

    function logic [15:0] sdt_row_masked(vaddr_t pc);
      logic [15:0] row;
      row = sdt[pc[13:5]];
      for (int w = 0; w < BTB_WAYS; w++) begin
        if (btb[pc[14:5]][w].valid && btb[pc[14:5]][w].tag == pc[36:15])
          row[btb[pc[14:5]][w].slot] = 1'b0;
      end
      return row;
    endfunction

    function logic [15:0] sdt_known_mask(vaddr_t pc);
      logic [15:0] known;
      known = ~sdt_unknown[pc[13:5]];
      for (int w = 0; w < BTB_WAYS; w++) begin
        if (btb[pc[14:5]][w].valid && btb[pc[14:5]][w].tag == pc[36:15])
          known[btb[pc[14:5]][w].slot] = 1'b1;
      end
      return known;
    endfunction

    function void sdt_write(vaddr_t pc, logic bit_value);
      sdt[pc[13:5]][pc[4:1]]         = bit_value;
      sdt_unknown[pc[13:5]][pc[4:1]] = 1'b0;
    endfunction

    // PREDICTION
    // Predicts the entry for a search at next_pc from the current state,
    // without changing it.
    function model_pred_t predict();
      model_pred_t p;
      vaddr_t      pc;
      int          first_way;
      int          second_way;
      int          pred_way;
      model_btb_t  entry;
      model_pht_t  pht_entry;
      model_ctb_t  ctb_entry;
      logic        first_taken;
      logic        pred_taken;

      pc               = next_pc;
      p                = '0;
      p.start_pc       = pc;
      p.ghist          = spec_history;
      p.ras_ptrs_known = ras_ptrs_known;
      p.ras_ptr        = ras_top_ptr;
      p.ras_alloc      = ras_alloc_ptr;
      p.ras_top_known  = ras_ptrs_known && ras[ras_top_ptr].addr_known;
      p.ras_top        = ras[ras_top_ptr].addr;
      p.sdt_taken      = sdt_row_masked(pc);
      p.sdt_known      = sdt_known_mask(pc);
      p.target_known   = 1'b1;

      // First two branches at or after the search address
      first_way        = -1;
      second_way       = -1;
      for (int s = 0; s < 16; s++) begin
        if (s < pc[4:1]) continue;
        for (int w = 0; w < BTB_WAYS; w++) begin
          entry = btb[pc[14:5]][w];
          if (!entry.valid || entry.tag != pc[36:15] || entry.slot != s) continue;
          if (first_way < 0) first_way = w;
          else if (second_way < 0) second_way = w;
        end
      end

      // PHT read for the block
      pht_entry  = pht[pht_index(pc, spec_history)];
      p.pht_hit  = pht_entry.valid && pht_entry.tag == pht_tag(pc, spec_history);
      p.pht_slot = pht_entry.slot;
      p.pht_ctr  = pht_entry.ctr;

      // Direction of both branches
      pred_way   = -1;
      pred_taken = 1'b0;
      if (first_way >= 0) begin
        first_taken = branch_taken(btb[pc[14:5]][first_way], p);
        if (first_taken || second_way < 0) begin
          pred_way   = first_way;
          pred_taken = first_taken;
        end else begin
          p.cond_first      = 1'b1;
          p.cond_first_slot = btb[pc[14:5]][first_way].slot;
          pred_way          = second_way;
          pred_taken        = branch_taken(btb[pc[14:5]][second_way], p);
        end
      end

      // Described branch
      p.br_kind = BRK_NONE;
      if (pred_way >= 0) begin
        entry     = btb[pc[14:5]][pred_way];
        p.br_pc   = {pc[63:5], entry.slot, 1'b0};
        p.br_kind = entry.kind;
        p.br_rvc  = entry.rvc;
        p.btb_hit = 1'b1;
        p.btb_way = BTB_WAY_W'(pred_way);
        p.btb_ctr = entry.ctr;
      end

      // Range and target
      p.taken = pred_taken;
      if (pred_taken) begin
        p.end_pc = link_address(p.br_pc, entry.rvc);
        if (entry.kind == BRK_RET) begin
          p.target       = ras[ras_top_ptr].addr;
          p.target_known = ras_ptrs_known && ras[ras_top_ptr].addr_known;
        end else begin
          p.target  = {pc[63:32], entry.target, 1'b0};
          ctb_entry = ctb[ctb_index(pc, spec_history)];
          if ((entry.kind == BRK_JALR || entry.kind == BRK_CALL) && ctb_entry.valid &&
              ctb_entry.tag == ctb_tag(
                  pc, spec_history
              ) && ctb_entry.slot == entry.slot) begin
            p.target  = {pc[63:32], ctb_entry.target, 1'b0};
            p.ctb_hit = 1'b1;
          end
        end
      end else begin
        p.end_pc = {pc[63:5], 5'b0} + 64'd32;
        p.target = p.end_pc;
      end
      return p;
    endfunction

    function logic branch_taken(model_btb_t entry, model_pred_t p);
      if (entry.kind != BRK_COND) return 1'b1;
      if (p.pht_hit && p.pht_slot == entry.slot) return p.pht_ctr[1];
      return entry.ctr[1];
    endfunction

    // PENDING CHANGES
    function bit any_pending();
      return pending[TABLE_BTB].size() + pending[TABLE_PHT].size() + pending[TABLE_CTB].size() > 0;
    endfunction

    // Undoes (or redoes) every pending change from position first on
    function void set_pending(model_table_e table_id, int first, bit apply);
      if (apply) begin
        for (int i = first; i < pending[table_id].size(); i++)
        write_delta(table_id, pending[table_id][i], 1'b1);
      end else begin
        for (int i = pending[table_id].size() - 1; i >= first; i--)
        write_delta(table_id, pending[table_id][i], 1'b0);
      end
    endfunction

    function void write_delta(model_table_e table_id, model_delta_t delta, bit apply);
      case (table_id)
        TABLE_BTB: btb[delta.index] = apply ? delta.new_set : delta.old_set;
        TABLE_PHT: pht[delta.index] = apply ? delta.new_pht : delta.old_pht;
        default:   ctb[delta.index] = apply ? delta.new_ctb : delta.old_ctb;
      endcase
    endfunction

    // Prediction with only the first applied[t] pending changes of each table
    function model_pred_t predict_with(int applied[TABLES]);
      model_pred_t p;
      for (int t = 0; t < TABLES; t++) set_pending(model_table_e'(t), applied[t], 1'b0);
      p = predict();
      for (int t = 0; t < TABLES; t++) set_pending(model_table_e'(t), applied[t], 1'b1);
      return p;
    endfunction

    // The design has applied at least the first count changes of a table
    function void retire(model_table_e table_id, int count);
      repeat (count) void'(pending[table_id].pop_front());
    endfunction

    // Changes of trains up to a cycle have landed before any later search
    function void retire_older_than(int last_cycle);
      for (int t = 0; t < TABLES; t++)
      while (pending[t].size() > 0 && pending[t][0].cycle <= last_cycle)
      void'(pending[t].pop_front());
    endfunction

    // History and return stack after the entry is written, and the next search
    function void advance(model_pred_t p);
      if (p.cond_first) spec_history = history_shift(spec_history, 1'b0);
      if (p.br_kind == BRK_COND) spec_history = history_shift(spec_history, p.taken);
      if (p.taken && p.br_kind == BRK_CALL) ras_push(link_address(p.br_pc, p.br_rvc));
      if (p.taken && p.br_kind == BRK_RET) ras_pop();
      next_pc = p.target;
    endfunction

    function void ras_push(vaddr_t addr);
      ras[ras_alloc_ptr].addr       = addr;
      ras[ras_alloc_ptr].addr_known = 1'b1;
      ras[ras_alloc_ptr].prev       = ras_top_ptr;
      ras[ras_alloc_ptr].prev_known = ras_ptrs_known;
      ras_top_ptr                   = ras_alloc_ptr;
      ras_alloc_ptr                 = ras_alloc_ptr + 1'b1;
    endfunction

    function void ras_pop();
      if (!ras[ras_top_ptr].prev_known) ras_ptrs_known = 1'b0;
      ras_top_ptr = ras[ras_top_ptr].prev;
    endfunction

    // Takes the pointers and the top address from a design entry while the
    // model cannot know them, after a flush that flushed pushes unseen.
    function void ras_resync(bp_meta_t meta);
      if (ras_ptrs_known) return;
      ras_top_ptr                 = meta.ras_ptr;
      ras_alloc_ptr               = meta.ras_alloc;
      ras[ras_top_ptr].addr       = meta.ras_top;
      ras[ras_top_ptr].addr_known = 1'b1;
      ras[ras_top_ptr].prev_known = 1'b0;
      ras_ptrs_known              = 1'b1;
    endfunction

    // Forgets whatever the entries behind the last checked one may have
    // written, and says whether any of them moved the stack pointers.
    function bit forget_unseen();
      logic        [  GHIST_W-1:0] saved_history;
      logic        [RAS_PTR_W-1:0] saved_top;
      logic        [RAS_PTR_W-1:0] saved_alloc;
      logic                        saved_known;
      model_ras_t                  saved_ras     [RAS_DEPTH];
      vaddr_t                      saved_pc;
      model_pred_t                 p;
      bit                          written       [RAS_DEPTH];
      bit                          moved;
      bit                          lost;

      saved_history = spec_history;
      saved_top     = ras_top_ptr;
      saved_alloc   = ras_alloc_ptr;
      saved_known   = ras_ptrs_known;
      saved_ras     = ras;
      saved_pc      = next_pc;
      foreach (written[i]) written[i] = 1'b0;
      moved = 1'b0;
      lost  = any_pending() && unseen_limit > 0;

      for (int n = 0; n < unseen_limit && !lost; n++) begin
        if (candidates.exists(int'(next_pc[14:5]))) lost = 1'b1;
        p = predict();
        if (!p.target_known || !ras_ptrs_known) lost = 1'b1;
        if (p.taken && p.br_kind == BRK_CALL) begin
          written[ras_alloc_ptr] = 1'b1;
          moved = 1'b1;
        end
        if (p.taken && p.br_kind == BRK_RET) moved = 1'b1;
        advance(p);
      end

      spec_history   = saved_history;
      ras_top_ptr    = saved_top;
      ras_alloc_ptr  = saved_alloc;
      ras_ptrs_known = saved_known;
      ras            = saved_ras;
      next_pc        = saved_pc;

      foreach (ras[i]) begin
        if (written[i] || lost) begin
          ras[i].addr_known = 1'b0;
          ras[i].prev_known = 1'b0;
        end
      end
      return moved || lost;
    endfunction

    // Forgets the whole stack, after a stream the model lost track of
    function void forget_all();
      foreach (ras[i]) begin
        ras[i].addr_known = 1'b0;
        ras[i].prev_known = 1'b0;
      end
      ras_ptrs_known = 1'b0;
    endfunction

    // REDIRECTS
    function void repair(vaddr_t restart, bp_meta_t meta, vaddr_t br_pc, br_kind_e kind,
                         logic taken, logic rvc);
      void'(forget_unseen());
      spec_history                = history_repair(meta, br_pc, kind, taken);
      ras_top_ptr                 = meta.ras_ptr;
      ras_alloc_ptr               = meta.ras_alloc;
      ras_ptrs_known              = 1'b1;
      ras[ras_top_ptr].addr       = meta.ras_top;
      ras[ras_top_ptr].addr_known = 1'b1;
      if (kind == BRK_CALL) ras_push(link_address(br_pc, rvc));
      if (kind == BRK_RET) ras_pop();
      next_pc = restart;
    endfunction

    function void flush(vaddr_t restart);
      if (forget_unseen()) ras_ptrs_known = 1'b0;
      spec_history = commit_history;
      next_pc      = restart;
    endfunction

    // BTB SETS
    function model_set_t get_set(int set);
      model_set_t value;
      for (int w = 0; w < BTB_WAYS; w++) value[w] = btb[set][w];
      return value;
    endfunction

    function void put_set(int set, model_set_t value);
      for (int w = 0; w < BTB_WAYS; w++) btb[set][w] = value[w];
    endfunction

    function int candidate_count(vaddr_t pc);
      return candidates.exists(int'(pc[14:5])) ? candidates[int'(pc[14:5])].size() : 1;
    endfunction

    function void select_candidate(vaddr_t pc, int k);
      if (candidates.exists(int'(pc[14:5]))) put_set(int'(pc[14:5]), candidates[int'(pc[14:5])][k]);
    endfunction

    // Keeps the contents that the design's entry agreed with
    function void keep_candidates(vaddr_t pc, bit keep[$]);
      model_set_t kept[$];
      int         set;
      set = int'(pc[14:5]);
      if (!candidates.exists(set)) return;
      foreach (keep[k]) if (keep[k]) kept.push_back(candidates[set][k]);
      if (kept.size() == 0) return;
      put_set(set, kept[0]);
      if (kept.size() == 1) candidates.delete(set);
      else candidates[set] = kept;
    endfunction

    function int btb_free_way(vaddr_t pc);
      for (int w = 0; w < BTB_WAYS; w++) if (!btb[pc[14:5]][w].valid) return w;
      return -1;
    endfunction

    // One update of one content of a set. An install into a full set yields
    // one content per victim way, because the round-robin pointer is not
    // modeled.
    function void update_set(model_set_t set, vaddr_t pc, br_kind_e kind, logic rvc, logic taken,
                             vaddr_t target, bit write_target, bit may_install,
                             logic [1:0] install_ctr, ref model_set_t results[$],
                             ref int sdt_value);
      int         way;
      int         free;
      model_btb_t entry;
      model_set_t victim;
      way  = -1;
      free = -1;
      for (int w = BTB_WAYS - 1; w >= 0; w--) begin
        if (set[w].valid && set[w].tag == pc[36:15] && set[w].slot == pc[4:1]) way = w;
        if (!set[w].valid) free = w;
      end
      sdt_value = -1;

      if (way >= 0) begin
        entry = set[way];
        if (kind == BRK_COND) begin
          set[way].ctr = counter_step(entry.ctr, taken);
          if (set[way].ctr[1] != entry.ctr[1]) sdt_value = int'(set[way].ctr[1]);
        end
        set[way].kind = kind;
        set[way].rvc  = rvc;
        if (write_target) set[way].target = target[31:1];
        results.push_back(set);
        return;
      end

      if (!may_install) begin
        results.push_back(set);
        return;
      end
      entry = '{
          valid: 1'b1,
          tag: pc[36:15],
          slot: pc[4:1],
          kind: kind,
          rvc: rvc,
          ctr: install_ctr,
          target: target[31:1]
      };
      // Only a conditional install writes its SDT bit
      if (kind == BRK_COND) sdt_value = int'(install_ctr[1]);
      if (free >= 0) begin
        set[free] = entry;
        results.push_back(set);
        return;
      end
      for (int w = 0; w < BTB_WAYS; w++) begin
        victim    = set;
        victim[w] = entry;
        results.push_back(victim);
      end
    endfunction

    // Applies a BTB update to every content the set can have
    function void update_btb(vaddr_t pc, br_kind_e kind, logic rvc, logic taken, vaddr_t target,
                             bit write_target, bit may_install, logic [1:0] install_ctr);
      model_set_t sets       [$];
      model_set_t results    [$];
      model_set_t unique_sets[$];
      model_set_t one        [$];
      int         sdt_values [$];
      int         value;
      int         set;
      bit         seen;
      set = int'(pc[14:5]);
      if (candidates.exists(set)) sets = candidates[set];
      else sets.push_back(get_set(set));
      if (may_install && btb_find(pc) < 0 && btb_free_way(pc) < 0) replacements++;

      foreach (sets[k]) begin
        one.delete();
        update_set(sets[k], pc, kind, rvc, taken, target, write_target, may_install, install_ctr,
                   one, value);
        foreach (one[r]) results.push_back(one[r]);
        sdt_values.push_back(value);
      end

      foreach (results[r]) begin
        seen = 1'b0;
        foreach (unique_sets[u]) if (unique_sets[u] == results[r]) seen = 1'b1;
        if (!seen) unique_sets.push_back(results[r]);
      end
      if (unique_sets.size() > MAX_CANDIDATES) begin
        candidates_dropped += unique_sets.size() - MAX_CANDIDATES;
        unique_sets = unique_sets[0:MAX_CANDIDATES-1];
      end
      put_set(set, unique_sets[0]);
      if (unique_sets.size() > 1) candidates[set] = unique_sets;
      else candidates.delete(set);

      // SDT, unknown where the contents disagree
      seen = 1'b0;
      foreach (sdt_values[k]) if (sdt_values[k] != sdt_values[0]) seen = 1'b1;
      if (seen) sdt_unknown[pc[13:5]][pc[4:1]] = 1'b1;
      else if (sdt_values[0] >= 0) sdt_write(pc, sdt_values[0][0]);
    endfunction

    // TRAINING
    function void train(bp_train_t t);
      logic               surprise;
      logic         [9:0] index;
      logic         [1:0] ctr;
      logic               pht_own;
      model_delta_t       delta;

      if (record_deltas) begin
        delta.cycle   = now;
        delta.old_set = btb[t.pc[14:5]];
        delta.old_pht = pht[pht_index(t.pc, t.meta.ghist)];
        delta.old_ctb = ctb[ctb_index(t.pc, t.meta.ghist)];
      end

      // BTB and SDT
      surprise = !t.taken && t.kind == BRK_COND && t.mispredict && t.meta.sdt_taken;
      if (surprise && btb_find(t.pc) < 0) surprise_installs++;
      // The metadata decides whether a train reaches the BTB at all. A train
      // that the BTB knew goes only when it mispredicted or moves its counter,
      // and one it missed only when it may be installed, so a train whose way
      // was replaced since its prediction is not reinstalled.
      if (btb_train_applies(t, surprise))
        update_btb(t.pc, t.kind, t.rvc, t.taken, t.target, t.taken && t.mispredict,
                   t.taken || surprise, t.taken ? ((t.kind == BRK_COND) ? 2'd2 : 2'd3) : 2'd1);

      // PHT
      if (t.kind == BRK_COND) begin
        index   = pht_index(t.pc, t.meta.ghist);
        pht_own = t.meta.pht_hit && t.meta.pht_slot == t.pc[4:1];
        if (pht_own) begin
          ctr = counter_step(t.meta.pht_ctr, t.taken);
          if (ctr != t.meta.pht_ctr)
            pht[index] = '{
                valid: 1'b1,
                tag: pht_tag(t.pc, t.meta.ghist),
                slot: t.pc[4:1],
                ctr: ctr
            };
        end else if (t.mispredict) begin
          pht[index] = '{
              valid: 1'b1,
              tag: pht_tag(t.pc, t.meta.ghist),
              slot: t.pc[4:1],
              ctr: t.taken ? 2'd2 : 2'd1
          };
        end
        commit_history = history_repair(t.meta, t.pc, t.kind, t.taken);
      end

      // CTB
      if ((t.kind == BRK_JALR || t.kind == BRK_CALL) && t.taken && t.mispredict && t.meta.btb_hit)
        ctb[ctb_index(
            t.pc, t.meta.ghist
        )] =
        '{
            valid: 1'b1,
            tag: ctb_tag(t.pc, t.meta.ghist),
            slot: t.pc[4:1],
            target: t.target[31:1]
        };

      if (record_deltas) begin
        delta.new_set = btb[t.pc[14:5]];
        delta.new_pht = pht[pht_index(t.pc, t.meta.ghist)];
        delta.new_ctb = ctb[ctb_index(t.pc, t.meta.ghist)];
        if (delta.new_set != delta.old_set) begin
          delta.index = int'(t.pc[14:5]);
          pending[TABLE_BTB].push_back(delta);
        end
        if (delta.new_pht != delta.old_pht) begin
          delta.index = int'(pht_index(t.pc, t.meta.ghist));
          pending[TABLE_PHT].push_back(delta);
        end
        if (delta.new_ctb != delta.old_ctb) begin
          delta.index = int'(ctb_index(t.pc, t.meta.ghist));
          pending[TABLE_CTB].push_back(delta);
        end
      end
    endfunction

    function bit btb_train_applies(bp_train_t t, logic surprise);
      if (t.kind != BRK_COND) return !t.meta.btb_hit || t.mispredict;
      if (t.meta.btb_hit)
        return t.mispredict || counter_step(t.meta.btb_ctr, t.taken) != t.meta.btb_ctr;
      return t.taken || surprise;
    endfunction

    // Whether a train touches nothing but a known set, the PHT and the CTB
    function bit train_is_simple(bp_train_t t);
      if (candidates.exists(int'(t.pc[14:5])) || train_writes_sdt(t)) return 1'b0;
      return btb_find(t.pc) >= 0 || !t.taken || btb_free_way(t.pc) >= 0;
    endfunction

    // Whether a train would write the SDT
    function bit train_writes_sdt(bp_train_t t);
      int way;
      way = btb_find(t.pc);
      if (way >= 0)
        return t.kind == BRK_COND && counter_step(
            btb[t.pc[14:5]][way].ctr, t.taken
        ) [1] != btb[t.pc[14:5]][way].ctr[1];
      if (t.taken) return t.kind == BRK_COND;
      return t.kind == BRK_COND && t.mispredict && t.meta.sdt_taken;
    endfunction

    // Decode install of a JAL or call that the BTB missed
    function void decode_install(idu_redirect_t r);
      if (!(r.br_kind == BRK_JAL || r.br_kind == BRK_CALL)) return;
      update_btb(r.br_pc, r.br_kind, r.rvc, 1'b1, r.pc, 1'b1, 1'b1, 2'd3);
    endfunction

  endclass

endpackage

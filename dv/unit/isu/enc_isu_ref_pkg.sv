// Transaction-level reference model of the issue unit, written from its note and the unit interfaces.
package enc_isu_ref_pkg;

  import enc_pkg::*;

  // ==========================================================================
  // CONSTANTS
  // ==========================================================================
  localparam int PORTS   = 5;      // FX0, FX1, LS0, LS1, FP
  localparam int P_FX0   = 0;
  localparam int P_FX1   = 1;
  localparam int P_LS0   = 2;
  localparam int P_LS1   = 3;
  localparam int P_FP    = 4;
  localparam int NONE    = -1;     // no op in a port outcome

  // Op states
  localparam int S_WAIT  = 0;      // in its entry, not issued
  localparam int S_RF    = 1;      // selected, in RF this or next cycle
  localparam int S_GONE  = 2;      // left its entry

  // Reject rules of the model
  localparam int RULE_DROP    = 0; // a pick carrying the rejected shadow issues nothing
  localparam int RULE_REPLACE = 1; // the port issues its oldest ready op without a decided shadow

  typedef logic [3:0] shadow_t;

  // ==========================================================================
  // MICRO-OP
  // ==========================================================================
  class isu_ref_op;
    int        uid;
    longint    age;            // dispatch order
    ren_uop_t  rop;
    int        port;
    int        state;
    int        avail;          // first cycle it may be selected
    int        sel_cycle;
    int        issues;         // number of selections that reached RF
    int        kills;
    bit        removed;
    shadow_t   shadow;         // union of its sources' shadows at the last evaluation
    shadow_t   sel_shadow;     // shadow when last selected
    bit        hold;           // keeps its entry through RF
    bit        elig;           // eligible in the cycle being evaluated
    string     reason;         // why it was not eligible
    int        d3_cycle;
    bit        br_owner;       // owns a branch-queue entry
    logic      pred_taken;
    vaddr_t    pred_target;
    bp_meta_t  meta;

    function bit head_only();
      return rop.uop.at_head || (rop.uop.fu == FU_SYS);
    endfunction
  endclass

  // Wakeup waiting for its broadcast cycle
  typedef struct {
    int      cycle;
    bit      is_fp;
    int      preg;
    shadow_t own;
    int      uid;              // producer, NONE for a recycle
    int      issue;            // producer selection it belongs to
  } delayed_t;

  // ==========================================================================
  // MODEL
  // ==========================================================================
  class enc_isu_ref;
    int           rule;
    int           cycle;
    isu_ref_op    ops [$];                 // ops that hold an entry or are in RF
    isu_ref_op    by_uid [int];
    isu_ref_op    rf [PORTS];              // op in RF in the current cycle
    bit           int_rdy [NUM_PREG_INT];
    shadow_t      int_sh [NUM_PREG_INT];
    bit           fp_rdy [NUM_PREG_FP];
    shadow_t      fp_sh [NUM_PREG_FP];
    delayed_t     delayed [$];
    string        fx0_slot [int];          // claimed write slots by cycle, with their claimer
    string        fp_slot [int];
    gct_tag_t     head_prev;
    bit           head_prev_valid;

    // Divider and FP divide
    bit           div_busy [2];            // selected and not yet announced, killed or removed
    int           div_sel [2];
    int           div_uid [2];
    int           div_free_from [2];       // first cycle a second one may be selected

    // Expected selection of the current cycle, checked in RF next cycle
    int           expected [PORTS];
    string        why [PORTS];

    // Statistics
    int           n_issue, n_kill, n_drop, n_replace, n_replace_op, n_replace_skip;
    int           n_fp_both, n_div_kill, n_head_only, n_rekill;

    function new(int rule);
      this.rule = rule;
      reset();
    endfunction

    function void reset();
      ops.delete();
      by_uid.delete();
      delayed.delete();
      fx0_slot.delete();
      fp_slot.delete();
      for (int p = 0; p < PORTS; p++) begin
        rf[p] = null;
        expected[p] = NONE;
      end
      for (int i = 0; i < NUM_PREG_INT; i++) begin
        int_rdy[i] = 1'b1;
        int_sh[i]  = '0;
      end
      for (int i = 0; i < NUM_PREG_FP; i++) begin
        fp_rdy[i] = 1'b1;
        fp_sh[i]  = '0;
      end
      for (int d = 0; d < 2; d++) begin
        div_busy[d] = 1'b0;
        div_free_from[d] = 0;
        div_uid[d] = NONE;
      end
      head_prev_valid = 1'b0;
    endfunction

    // ------------------------------------------------------------------------
    // CLASSES AND LATENCIES
    // ------------------------------------------------------------------------
    static function bit fp_data(uop_t uop);
      return (uop.src1_valid && uop.src1.is_fp) || (uop.src2_valid && uop.src2.is_fp);
    endfunction

    static function int port_of(uop_t uop);
      case (uop.fu)
        FU_LD, FU_STA: return P_LS0 + int'(uop.side);
        FU_FMA, FU_FMISC, FU_FDIV: return P_FP;
        FU_STD: return fp_data(uop) ? P_FP : P_FX0 + int'(uop.side);
        default: return P_FX0 + int'(uop.side);
      endcase
    endfunction

    // Write slot counted from the select cycle, 0 when the op claims none
    static function int write_slot(uop_t uop);
      case (uop.fu)
        FU_ALU, FU_BR, FU_SYS: return LAT_ALU + 2;
        FU_MUL: return LAT_MUL + 2;
        FU_FMA: return LAT_FMA + 2;
        FU_FMISC: return LAT_FMISC + 2;
        default: return 0;
      endcase
    endfunction

    // Only a register result claims a slot of the write port
    static function bit claims(uop_t uop, int port);
      if ((port != P_FX0) && (port != P_FP)) return 1'b0;
      return (write_slot(uop) != 0) && uop.dst_valid;
    endfunction

    // Cycles from select to the broadcast, or -1 when nothing is woken here
    static function int wake_delay(uop_t uop);
      if (!uop.dst_valid) return -1;
      case (uop.fu)
        FU_ALU, FU_BR, FU_SYS: return LAT_ALU - 1;
        FU_MUL: return LAT_MUL - 1;
        FU_FMA: return LAT_FMA - 1;
        FU_FMISC: return LAT_FMISC - 1;
        FU_LD: return LAT_LOAD - 1;
        default: return -1;
      endcase
    endfunction

    static function bit is_zero_src(logic valid, lreg_t lreg, preg_t preg);
      return !valid || (!lreg.is_fp && (preg == '0));
    endfunction

    static function bit older(isu_ref_op a, isu_ref_op b);
      return a.age < b.age;
    endfunction

    // Shadow ids decided in cycle c, of the loads issued in c - 5
    static function shadow_t decided_ids(int c);
      shadow_t ids;
      ids = '0;
      for (int p = 0; p < NUM_LS_PIPES; p++) begin
        ids[2 * p + ((c + 1) & 1)] = 1'b1;
      end
      return ids;
    endfunction

    static function shadow_t own_id(int pipe, int c);
      shadow_t ids;
      ids = '0;
      ids[2 * pipe + (c & 1)] = 1'b1;
      return ids;
    endfunction

    static function shadow_t rejected_ids(int c, logic [NUM_LS_PIPES-1:0] reject);
      shadow_t ids;
      ids = '0;
      for (int p = 0; p < NUM_LS_PIPES; p++) begin
        if (reject[p]) ids[2 * p + ((c + 1) & 1)] = 1'b1;
      end
      return ids;
    endfunction

    // ------------------------------------------------------------------------
    // READY STATE
    // ------------------------------------------------------------------------
    function bit src_ready(logic valid, lreg_t lreg, preg_t preg, output shadow_t sh);
      sh = '0;
      if (is_zero_src(valid, lreg, preg)) return 1'b1;
      if (lreg.is_fp) begin
        sh = fp_sh[preg];
        return fp_rdy[preg];
      end
      sh = int_sh[preg];
      return int_rdy[preg];
    endfunction

    function bit op_ready(isu_ref_op op, output shadow_t sh);
      shadow_t s1, s2, s3;
      bit      r;
      r = src_ready(op.rop.uop.src1_valid, op.rop.uop.src1, op.rop.psrc1, s1)
        & src_ready(op.rop.uop.src2_valid, op.rop.uop.src2, op.rop.psrc2, s2)
        & src_ready(op.rop.uop.src3_valid, op.rop.uop.src3, op.rop.psrc3, s3);
      sh = s1 | s2 | s3;
      return r;
    endfunction

    function void set_ready(bit is_fp, int preg, shadow_t sh);
      if (is_fp) begin
        fp_rdy[preg] = 1'b1;
        fp_sh[preg]  = sh;
      end else if (preg != 0) begin
        int_rdy[preg] = 1'b1;
        int_sh[preg]  = sh;
      end
    endfunction

    function void clear_ready(bit is_fp, int preg);
      if (is_fp) begin
        fp_rdy[preg] = 1'b0;
        fp_sh[preg]  = '0;
      end else if (preg != 0) begin
        int_rdy[preg] = 1'b0;
        int_sh[preg]  = '0;
      end
    endfunction

    // ------------------------------------------------------------------------
    // WRITE SLOTS AND DIVIDERS
    // ------------------------------------------------------------------------
    function bit slot_taken(int port, int at);
      return (port == P_FX0) ? fx0_slot.exists(at) : fp_slot.exists(at);
    endfunction

    function void claim_slot(int port, int at, string owner);
      if (port == P_FX0) fx0_slot[at] = owner;
      else fp_slot[at] = owner;
    endfunction

    function void age_slots();
      int keys [$];
      foreach (fx0_slot[k]) if (k < cycle - 2) keys.push_back(k);
      foreach (keys[i]) fx0_slot.delete(keys[i]);
      keys.delete();
      foreach (fp_slot[k]) if (k < cycle - 2) keys.push_back(k);
      foreach (keys[i]) fp_slot.delete(keys[i]);
    endfunction

    function string slots_text(int port, int from, int to);
      string t;
      t = "";
      for (int at = from; at <= to; at++) begin
        if (!slot_taken(port, at)) t = {t, $sformatf(" [%0d free]", at)};
        else if (port == P_FX0) t = {t, $sformatf(" [%0d %s]", at, fx0_slot[at])};
        else t = {t, $sformatf(" [%0d %s]", at, fp_slot[at])};
      end
      return t;
    endfunction

    static function int div_of_port(int port);
      return (port == P_FX0) ? 0 : 1;
    endfunction

    function void div_leave(int d, int free_from);
      div_busy[d] = 1'b0;
      div_uid[d] = NONE;
      div_free_from[d] = free_from;
    endfunction

    // ------------------------------------------------------------------------
    // ELIGIBILITY
    // ------------------------------------------------------------------------
    function bit eligible(isu_ref_op op, int c);
      shadow_t sh;
      int      at;
      int      d;
      op.reason = "";
      if (op.removed || (op.state != S_WAIT) || (op.avail > c)) begin
        op.reason = $sformatf("not waiting (state %0d, from cycle %0d)", op.state, op.avail);
        return 1'b0;
      end
      if (!op_ready(op, sh)) begin
        op.reason = $sformatf("sources not ready (%s)", sources_text(op));
        return 1'b0;
      end
      op.shadow = sh;
      if (op.head_only() && !(head_prev_valid && (head_prev == op.rop.gct))) begin
        op.reason = "head-only op whose group was not the head last cycle";
        return 1'b0;
      end

      // Write slot, and no claim next to a claimed slot while a divide is in flight
      if (claims(op.rop.uop, op.port)) begin
        at = c + write_slot(op.rop.uop);
        if (slot_taken(op.port, at)) begin
          op.reason = $sformatf("write slot %0d taken", at);
          return 1'b0;
        end
        d = div_of_port(op.port);
        if (div_busy[d] && (slot_taken(op.port, at - 1) || slot_taken(op.port, at + 1))) begin
          op.reason = $sformatf("divide in flight and a slot next to %0d taken", at);
          return 1'b0;
        end
      end

      // One divide of each kind in flight
      if ((op.rop.uop.fu == FU_DIV) || (op.rop.uop.fu == FU_FDIV)) begin
        d = (op.rop.uop.fu == FU_DIV) ? 0 : 1;
        if (div_busy[d] || (c < div_free_from[d])) begin
          op.reason = $sformatf("divide in flight (selected %0d, busy %0d, free from %0d)",
                                div_sel[d], div_busy[d], div_free_from[d]);
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    function string src_text(logic valid, lreg_t lreg, preg_t preg);
      shadow_t sh;
      if (!valid) return "-";
      return $sformatf("%s%0d:%0d/%b", lreg.is_fp ? "f" : "x", preg, src_ready(valid, lreg, preg, sh), sh);
    endfunction

    function string sources_text(isu_ref_op op);
      return $sformatf("%s %s %s", src_text(op.rop.uop.src1_valid, op.rop.uop.src1, op.rop.psrc1),
                       src_text(op.rop.uop.src2_valid, op.rop.uop.src2, op.rop.psrc2),
                       src_text(op.rop.uop.src3_valid, op.rop.uop.src3, op.rop.psrc3));
    endfunction

    // Oldest eligible op of a list, skipping those that carry any id of a mask. The entries
    // are kept in dispatch order, so the list needs no sort.
    static function isu_ref_op oldest(ref isu_ref_op list [$], input shadow_t avoid);
      foreach (list[i]) begin
        if (list[i].elig && ((list[i].shadow & avoid) == 0)) return list[i];
      end
      return null;
    endfunction

    // An op the reject does not reach was passed over for a decided id
    static function bit oldest_clean_skipped(ref isu_ref_op list [$], input isu_ref_op first,
                                             input isu_ref_op pick, input shadow_t rejected);
      foreach (list[i]) begin
        if (list[i] == pick) return 1'b0;
        if (list[i] != first && list[i].elig && ((list[i].shadow & rejected) == 0)) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Pick of one list under the reject rule
    function isu_ref_op pick_of(ref isu_ref_op list [$], input int c, input shadow_t rejected,
                                input int p);
      isu_ref_op pick;
      pick = oldest(list, '0);
      if (pick != null && ((pick.shadow & rejected) != 0)) begin
        why[p] = $sformatf("%s carries a rejected load shadow", op_text(pick));
        if (rule == RULE_REPLACE) begin
          isu_ref_op first;
          first = pick;
          pick = oldest(list, decided_ids(c));
          n_replace++;
          if (pick != null) n_replace_op++;
          if (oldest_clean_skipped(list, first, pick, rejected)) n_replace_skip++;
        end else begin
          pick = null;
          n_drop++;
        end
      end
      return pick;
    endfunction

    // Expected selection of cycle c, before this cycle's events
    function void compute_expected(int c, bit flush, bit redirect, gct_tag_t redir_gct,
                                   logic [SLOT_W-1:0] redir_slot,
                                   logic [NUM_LS_PIPES-1:0] reject,
                                   logic [NUM_LS_PIPES-1:0] recycle);
      isu_ref_op cand [PORTS][$];
      isu_ref_op list [$];
      isu_ref_op pick;
      shadow_t   rejected;
      rejected = rejected_ids(c, reject);
      foreach (ops[i]) begin
        isu_ref_op op;
        op = ops[i];
        if (op.removed || (op.state != S_WAIT)) continue;
        if (redirect && younger(op, redir_gct, redir_slot)) continue;
        op.elig = eligible(op, c);
        if (op.elig) cand[op.port].push_back(op);
      end
      for (int p = 0; p < PORTS; p++) begin
        expected[p] = NONE;
        why[p] = "no op ready";
        if (flush) begin
          why[p] = "flush cycle";
          continue;
        end
        if ((p == P_LS0 || p == P_LS1) && recycle[p - P_LS0]) begin
          why[p] = "recycle takes the port";
          continue;
        end
        list = cand[p];
        if (p == P_FP) begin
          bit side_ready [2];
          side_ready = '{0, 0};
          foreach (list[i]) side_ready[list[i].rop.uop.side] = 1'b1;
          if (side_ready[0] && side_ready[1]) n_fp_both++;
        end
        if ((p == P_FP) && (rule == RULE_REPLACE)) begin
          // The rule applies on each side, and the port takes the older side pick
          isu_ref_op side_list [$];
          isu_ref_op side_pick [2];
          for (int s = 0; s < ISU_SIDES; s++) begin
            side_list.delete();
            foreach (list[i]) if (int'(list[i].rop.uop.side) == s) side_list.push_back(list[i]);
            side_pick[s] = pick_of(side_list, c, rejected, p);
          end
          pick = side_pick[0];
          if (pick == null || (side_pick[1] != null && older(side_pick[1], pick))) pick = side_pick[1];
        end else begin
          pick = pick_of(list, c, rejected, p);
        end
        if (pick != null) expected[p] = pick.uid;
      end
    endfunction

    static function bit younger(isu_ref_op op, gct_tag_t gct, logic [SLOT_W-1:0] slot);
      return gct_older(gct, op.rop.gct) || ((op.rop.gct == gct) && (op.rop.slot > slot));
    endfunction

    function isu_ref_op find(gct_tag_t gct, logic [SLOT_W-1:0] slot);
      foreach (ops[i]) begin
        if (!ops[i].removed && (ops[i].rop.gct == gct) && (ops[i].rop.slot == slot)) return ops[i];
      end
      return null;
    endfunction

    function string expected_text(int p);
      if (expected[p] == NONE) return $sformatf("none (%s)", why[p]);
      return op_text(by_uid[expected[p]]);
    endfunction

    static function string op_text(isu_ref_op op);
      if (op == null) return "none";
      return $sformatf("uid%0d(gct %0d.%0d slot %0d %s)", op.uid, op.rop.gct.wrap,
                       op.rop.gct.idx, op.rop.slot, op.rop.uop.fu.name());
    endfunction

    // ------------------------------------------------------------------------
    // A SELECTION SEEN IN RF
    // ------------------------------------------------------------------------
    // Op picked in cycle c (seen in RF in c + 1)
    function void take_pick(isu_ref_op op, int c);
      int      at;
      int      delay;
      shadow_t live;
      op.state = S_RF;
      op.sel_cycle = c;
      op.issues++;
      op.sel_shadow = op.shadow;
      if (op.head_only()) n_head_only++;
      live = op.shadow & ~decided_ids(c);
      op.hold = (live != 0);
      n_issue++;

      // The claim stays when the op is later killed or removed
      if (claims(op.rop.uop, op.port)) begin
        at = c + write_slot(op.rop.uop);
        claim_slot(op.port, at, $sformatf("%s selected in %0d", op_text(op), c));
      end

      if (op.rop.uop.fu == FU_DIV || op.rop.uop.fu == FU_FDIV) begin
        int d;
        d = (op.rop.uop.fu == FU_DIV) ? 0 : 1;
        div_busy[d] = 1'b1;
        div_sel[d] = c;
        div_uid[d] = op.uid;
      end

      delay = wake_delay(op.rop.uop);
      if (delay == 0) begin
        set_ready(op.rop.uop.dst.is_fp, op.rop.pdst, live);
      end else if (delay > 0) begin
        delayed_t w;
        w.cycle = c + delay;
        w.is_fp = op.rop.uop.dst.is_fp;
        w.preg  = op.rop.pdst;
        w.own   = (op.rop.uop.fu == FU_LD) ? own_id(op.port - P_LS0, c) : '0;
        w.uid   = op.uid;
        w.issue = op.issues;
        delayed.push_back(w);
      end
    endfunction

    // ------------------------------------------------------------------------
    // EVENTS OF A CYCLE
    // ------------------------------------------------------------------------
    function void remove_op(isu_ref_op op);
      op.removed = 1'b1;
      op.state = S_GONE;
      for (int d = 0; d < 2; d++) begin
        if (div_busy[d] && (div_uid[d] == op.uid)) div_leave(d, cycle + 1);
      end
    endfunction

    function void flush_all();
      foreach (ops[i]) remove_op(ops[i]);
      for (int d = 0; d < 2; d++) begin
        if (div_busy[d]) div_leave(d, cycle + 1);
      end
      ops.delete();
      delayed.delete();
      for (int p = 0; p < PORTS; p++) rf[p] = null;
      for (int i = 0; i < NUM_PREG_INT; i++) begin
        int_rdy[i] = 1'b1;
        int_sh[i]  = '0;
      end
      for (int i = 0; i < NUM_PREG_FP; i++) begin
        fp_rdy[i] = 1'b1;
        fp_sh[i]  = '0;
      end
    endfunction

    function void redirect_to(gct_tag_t gct, logic [SLOT_W-1:0] slot);
      foreach (ops[i]) begin
        if (!ops[i].removed && younger(ops[i], gct, slot)) remove_op(ops[i]);
      end
      // A divide that left its entry is still in flight
      for (int d = 0; d < 2; d++) begin
        if (div_busy[d] && younger(by_uid[div_uid[d]], gct, slot)) div_leave(d, cycle + 1);
      end
    endfunction

    // Load decisions of cycle c, with their clears, kills and releases
    function void decide(int c, logic [NUM_LS_PIPES-1:0] reject);
      shadow_t rejected;
      shadow_t decided;
      rejected = rejected_ids(c, reject);
      decided = decided_ids(c);
      for (int i = 0; i < NUM_PREG_INT; i++) begin
        if ((int_sh[i] & rejected) != 0) begin
          int_rdy[i] = 1'b0;
          int_sh[i] = '0;
        end
        int_sh[i] &= ~decided;
      end
      for (int i = 0; i < NUM_PREG_FP; i++) begin
        if ((fp_sh[i] & rejected) != 0) begin
          fp_rdy[i] = 1'b0;
          fp_sh[i] = '0;
        end
        fp_sh[i] &= ~decided;
      end
      for (int p = 0; p < PORTS; p++) begin
        isu_ref_op op;
        op = rf[p];
        if (op == null || op.removed) continue;
        if ((op.sel_shadow & rejected) != 0) begin
          op.state = S_WAIT;
          op.avail = c + 1;
          op.kills++;
          n_kill++;
          if (op.kills > 1) n_rekill++;
          if (op.rop.uop.fu == FU_DIV || op.rop.uop.fu == FU_FDIV) n_div_kill++;
          for (int d = 0; d < 2; d++) begin
            if (div_busy[d] && (div_uid[d] == op.uid)) div_leave(d, c + 1);
          end
        end else begin
          op.state = S_GONE;
        end
      end
    endfunction

    function bit expect_kill(int p, int c, logic [NUM_LS_PIPES-1:0] reject);
      if (rf[p] == null) return 1'b0;
      return (rf[p].sel_shadow & rejected_ids(c, reject)) != 0;
    endfunction

    function void broadcast(int c);
      delayed_t keep [$];
      foreach (delayed[i]) begin
        delayed_t w;
        w = delayed[i];
        if (w.cycle > c) begin
          keep.push_back(w);
          continue;
        end
        if (w.uid != NONE) begin
          isu_ref_op p;
          p = by_uid[w.uid];
          if (p.removed || (p.issues != w.issue) || (p.kills >= w.issue)) continue;
        end
        set_ready(w.is_fp, w.preg, w.own);
      end
      delayed = keep;
    endfunction

    function void recycle(int pipe, int c, recycle_t rc);
      delayed_t w;
      if (!rc.valid || !rc.dst_valid) return;
      w.cycle = c + LAT_LOAD - 1;
      w.is_fp = rc.is_fp;
      w.preg  = rc.pdst;
      w.own   = own_id(pipe, c);
      w.uid   = NONE;
      w.issue = 0;
      delayed.push_back(w);
    endfunction

    // Divide announcement in cycle c, which claims slot c + WAKE_AHEAD
    function void announce(int d, int c, wakeup_t wk);
      if (!wk.valid) return;
      set_ready(wk.is_fp, wk.preg, '0);
      claim_slot((d == 0) ? P_FX0 : P_FP, c + WAKE_AHEAD, $sformatf("announcement in %0d", c));
      if (div_busy[d]) div_leave(d, c + WAKE_AHEAD);
    endfunction

    function void write_entry(isu_ref_op op, int c);
      op.port = port_of(op.rop.uop);
      op.state = S_WAIT;
      op.avail = c + 1;
      op.d3_cycle = c;
      ops.push_back(op);
      by_uid[op.uid] = op;
      if (op.rop.uop.dst_valid) clear_ready(op.rop.uop.dst.is_fp, op.rop.pdst);
    endfunction

    function void drop_gone();
      isu_ref_op keep [$];
      foreach (ops[i]) begin
        if (ops[i].state != S_GONE) keep.push_back(ops[i]);
      end
      ops = keep;
    endfunction

    // Entries held at the end of cycle c
    function void occupancy(int c, output int held [ISU_SIDES]);
      held = '{0, 0};
      foreach (ops[i]) begin
        isu_ref_op op;
        int        s;
        op = ops[i];
        s = int'(op.rop.uop.side);
        if (op.removed) continue;
        if (op.state == S_WAIT) held[s]++;
        else if (op.state == S_RF && op.sel_cycle == c) begin
          if (op.hold) held[s]++;
        end
      end
    endfunction

  endclass

endpackage

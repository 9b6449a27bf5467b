// Testbench of the issue unit against its transaction-level model.
module tb_isu;

  import enc_pkg::*;
  import tb_isu_pkg::*;

  localparam int unsigned MAX_CYCLES = 200000;
  localparam int unsigned STALL_LIMIT = 3000;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                                 clk;
  logic                                 rst_n;
  flush_t                               gct_flush;
  redirect_t                            fxu_redirect;
  gct_tag_t                             gct_head;
  complete_t                            gct_complete;
  disp_group_t                          idu_dispatch;
  ren_group_t                           map_rename;
  logic [ISU_SIDES-1:0][ISU_CNT_W-1:0]  isu_idu_free;
  logic [ISU_SIDES-1:0][BQ_IDX_W-1:0]   isu_idu_bq_free;
  logic [ISU_SIDES-1:0][BQ_IDX_W-1:0]   isu_map_bq_tail;
  issue_t [NUM_FX_PIPES-1:0]            isu_fx_issue;
  issue_t [NUM_LS_PIPES-1:0]            isu_ls_issue;
  issue_t                               isu_fp_issue;
  logic [NUM_FX_PIPES-1:0]              isu_fx_kill;
  logic [NUM_LS_PIPES-1:0]              isu_ls_kill;
  logic                                 isu_fp_kill;
  wakeup_t                              fxu_isu_wakeup;
  wakeup_t                              fpu_isu_wakeup;
  recycle_t [NUM_LS_PIPES-1:0]          lsu_isu_recycle;
  logic [NUM_LS_PIPES-1:0]              lsu_isu_reject;
  bq_resolve_t [NUM_FX_PIPES-1:0]       fxu_isu_resolve;
  bp_train_t                            isu_bpu_train;

  enc_isu u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .gct_flush_i       (gct_flush),
    .fxu_redirect_i    (fxu_redirect),
    .gct_head_i        (gct_head),
    .gct_complete_i    (gct_complete),
    .idu_dispatch_i    (idu_dispatch),
    .map_rename_i      (map_rename),
    .isu_idu_free_o    (isu_idu_free),
    .isu_idu_bq_free_o (isu_idu_bq_free),
    .isu_map_bq_tail_o (isu_map_bq_tail),
    .isu_fx_issue_o    (isu_fx_issue),
    .isu_ls_issue_o    (isu_ls_issue),
    .isu_fp_issue_o    (isu_fp_issue),
    .isu_fx_kill_o     (isu_fx_kill),
    .isu_ls_kill_o     (isu_ls_kill),
    .isu_fp_kill_o     (isu_fp_kill),
    .fxu_isu_wakeup_i  (fxu_isu_wakeup),
    .fpu_isu_wakeup_i  (fpu_isu_wakeup),
    .lsu_isu_recycle_i (lsu_isu_recycle),
    .lsu_isu_reject_i  (lsu_isu_reject),
    .fxu_isu_resolve_i (fxu_isu_resolve),
    .isu_bpu_train_o   (isu_bpu_train)
  );

  initial begin
    rst_n = 1'b0;
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ==========================================================================
  // TEST KNOBS
  // ==========================================================================
  string test_name;
  bit    debug;
  int    trace_from;
  int    seed;
  int    groups_to_send;
  int    pct_load;
  int    pct_store;
  int    pct_fp;
  int    pct_mul;
  int    pct_div;
  int    pct_branch;
  int    pct_sys;
  int    pct_reject;
  int    pct_mispredict;
  int    flush_period;
  int    pct_dispatch;
  int    pct_walker;

  // ==========================================================================
  // MODEL STATE
  // ==========================================================================
  int        now;
  int        errors;
  int        next_id;
  int        next_seq;
  op_rec     live_ops [$];
  grp_rec    gct_q [$];
  gct_tag_t  gct_tail;
  gct_tag_t  gct_head_prev;
  int        groups_sent;
  int        groups_done;
  int        last_progress;

  // Physical registers
  int        int_free [$];
  int        fp_free [$];
  int        int_settled [$];
  int        fp_settled [$];
  int        refs [2][128];

  // Branch queues
  int        bq_head [2];
  int        bq_tail [2];
  int        bq_count [2];
  op_rec     bq_entry [2][BQ_DEPTH];

  // Pipelines between cycles
  int        g2_pending [2];
  grp_rec    d3_group;
  op_rec     expect_port [5];      // FX0, FX1, LS0, LS1, FP selected this cycle
  op_rec     rf_op [5];
  bp_train_t expect_train;
  bit        expect_train_valid;

  // Write-port claims: cycle numbers
  int        fx0_claims [int];
  int        fp_claims [int];
  int        div_announces [$];
  int        fdiv_announces [$];
  op_rec     div_op;
  op_rec     fdiv_op;
  int        div_ready_at;
  int        fdiv_ready_at;

  // LSU and FXU behaviour
  op_rec     recycle_q [2][$];
  int        recycle_at [2][$];
  op_rec     resolve_next [2];
  op_rec     redirect_cands [$];
  int        next_flush;

  // Directed review case
  op_rec     review_load;
  op_rec     review_mid;
  op_rec     review_last;

  // Statistics
  int        stat_issue;
  int        stat_kill;
  int        stat_reject;
  int        stat_dropped;
  int        stat_replaced;
  int        stat_replaced_fx;
  int        stat_replaced_ls;
  int        stat_replaced_fp;
  int        stat_recycle;
  int        stat_redirect;
  int        stat_flush;
  int        stat_train;
  int        stat_review2;
  int        stat_reset;
  int        reset_period;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) begin
      $error("cycle %0d: %s", now, msg);
    end
  endfunction

  function automatic int pct(int p);
    return ($urandom_range(99) < p) ? 1 : 0;
  endfunction

  // ==========================================================================
  // REGISTER POOLS
  // ==========================================================================
  function automatic int take_preg(bit is_fp);
    int r;
    if (is_fp) begin
      if (fp_free.size() == 0) return -1;
      r = fp_free.pop_front();
    end else begin
      if (int_free.size() == 0) return -1;
      r = int_free.pop_front();
    end
    return r;
  endfunction

  function automatic void give_preg(bit is_fp, int r);
    foreach (fp_free[i]) if (is_fp && fp_free[i] == r) fail($sformatf("model frees f%0d twice", r));
    foreach (int_free[i]) if (!is_fp && int_free[i] == r) fail($sformatf("model frees x%0d twice", r));
    if (is_fp) fp_free.push_back(r);
    else int_free.push_back(r);
  endfunction

  // A finished value becomes architectural; an old one with no reader is freed
  function automatic void settle_preg(bit is_fp, int r);
    if (is_fp) begin
      fp_settled.push_back(r);
      if (fp_settled.size() > 24) begin
        foreach (fp_settled[i]) begin
          if (refs[1][fp_settled[i]] == 0 && fp_settled[i] != r) begin
            int old;
            old = fp_settled[i];
            fp_settled.delete(i);
            give_preg(1'b1, old);
            break;
          end
        end
      end
    end else begin
      int_settled.push_back(r);
      if (int_settled.size() > 24) begin
        foreach (int_settled[i]) begin
          if (refs[0][int_settled[i]] == 0 && int_settled[i] != r) begin
            int old;
            old = int_settled[i];
            int_settled.delete(i);
            give_preg(1'b0, old);
            break;
          end
        end
      end
    end
  endfunction

  // ==========================================================================
  // GROUP GENERATION
  // ==========================================================================
  function automatic void pick_source(op_rec op, int k, bit is_fp);
    int    choice;
    op_rec cands [$];
    op.src_valid[k] = 1'b1;
    op.src_fp[k]    = is_fp;
    op.producer[k]  = null;
    choice = $urandom_range(99);
    foreach (live_ops[i]) begin
      if (!live_ops[i].removed && live_ops[i].dst_valid && live_ops[i].dst_fp == is_fp &&
          live_ops[i].entered) begin
        cands.push_back(live_ops[i]);
      end
    end
    if (choice < 55 && cands.size() > 0) begin
      int pick;
      pick = cands.size() - 1 - $urandom_range((cands.size() > 8) ? 7 : cands.size() - 1);
      op.producer[k] = cands[pick];
      op.psrc[k]     = cands[pick].pdst;
    end else if (!is_fp && choice < 65) begin
      op.psrc[k] = 0;
    end else if (is_fp) begin
      op.psrc[k] = fp_settled[$urandom_range(fp_settled.size() - 1)];
    end else begin
      op.psrc[k] = int_settled[$urandom_range(int_settled.size() - 1)];
    end
    refs[is_fp][op.psrc[k]]++;
  endfunction

  function automatic op_rec new_op(fu_e fu, int slot);
    op_rec op;
    op = new();
    op.id     = next_id++;
    op.seq    = next_seq++;
    op.fu     = fu;
    op.slot   = slot;
    op.opcode = '0;
    op.kind   = BRK_NONE;
    return op;
  endfunction

  // Fill sources and destination by class
  function automatic bit shape_op(op_rec op);
    bit dst_fp;
    op.dst_valid = 1'b0;
    dst_fp = 1'b0;
    unique case (op.fu)
      FU_ALU: begin
        pick_source(op, 0, 1'b0);
        if (pct(70)) pick_source(op, 1, 1'b0);
        op.dst_valid = pct(92);
      end
      FU_BR: begin
        unique case ($urandom_range(2))
          0: begin
            op.opcode = op_t'(BR_BEQ);
            op.kind   = BRK_COND;
            pick_source(op, 0, 1'b0);
            pick_source(op, 1, 1'b0);
            op.has_bq = 1'b1;
          end
          1: begin
            op.opcode = op_t'(BR_JALR);
            op.kind   = BRK_JALR;
            pick_source(op, 0, 1'b0);
            op.dst_valid = pct(50);
            op.has_bq = 1'b1;
          end
          default: begin
            op.opcode = op_t'(BR_JAL);
            op.kind   = BRK_JAL;
            op.dst_valid = 1'b1;
          end
        endcase
      end
      FU_MUL: begin
        pick_source(op, 0, 1'b0);
        pick_source(op, 1, 1'b0);
        op.dst_valid = 1'b1;
      end
      FU_DIV: begin
        pick_source(op, 0, 1'b0);
        pick_source(op, 1, 1'b0);
        op.dst_valid = pct(90);
      end
      FU_SYS: begin
        pick_source(op, 0, 1'b0);
        op.dst_valid = pct(80);
      end
      FU_LD: begin
        pick_source(op, 0, 1'b0);
        op.dst_valid = 1'b1;
        dst_fp = pct(pct_fp);
      end
      FU_STA: begin
        pick_source(op, 0, 1'b0);
      end
      FU_STD: begin
        pick_source(op, 1, pct(pct_fp) == 1);
      end
      FU_FMA: begin
        pick_source(op, 0, 1'b1);
        pick_source(op, 1, 1'b1);
        if (pct(50)) pick_source(op, 2, 1'b1);
        op.dst_valid = 1'b1;
        dst_fp = 1'b1;
      end
      FU_FMISC: begin
        if (pct(30)) begin
          pick_source(op, 0, 1'b0);
          dst_fp = 1'b1;
        end else begin
          pick_source(op, 0, 1'b1);
          if (pct(50)) pick_source(op, 1, 1'b1);
          dst_fp = pct(70);
        end
        op.dst_valid = 1'b1;
      end
      FU_FDIV: begin
        pick_source(op, 0, 1'b1);
        pick_source(op, 1, 1'b1);
        op.dst_valid = 1'b1;
        dst_fp = 1'b1;
      end
      default: ;
    endcase
    if (op.dst_valid) begin
      op.dst_fp = dst_fp;
      op.pdst   = take_preg(dst_fp);
      if (op.pdst < 0) begin
        op.dst_valid = 1'b0;
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic fu_e random_fu();
    int r;
    r = $urandom_range(99);
    if (r < pct_load) return FU_LD;
    r -= pct_load;
    if (r < pct_store) return (pct(50) ? FU_STA : FU_STD);
    r -= pct_store;
    if (r < pct_fp) begin
      unique case ($urandom_range(9))
        0: return FU_FDIV;
        1, 2, 3, 4: return FU_FMA;
        default: return FU_FMISC;
      endcase
    end
    r -= pct_fp;
    if (r < pct_mul) return FU_MUL;
    r -= pct_mul;
    if (r < pct_div) return FU_DIV;
    r -= pct_div;
    if (r < pct_branch) return FU_BR;
    r -= pct_branch;
    if (r < pct_sys) return FU_SYS;
    return FU_ALU;
  endfunction

  function automatic void release_sources(op_rec op);
    for (int k = 0; k < 3; k++) begin
      if (op.src_valid[k]) begin
        refs[op.src_fp[k]][op.psrc[k]]--;
      end
    end
  endfunction

  // Build the G2 group within the resources the DUT reports
  function automatic grp_rec make_group(ref op_rec forced [$]);
    grp_rec g;
    int     size;
    int     side_count [2];
    bit     branch_taken;
    bit     alone;
    g = new();
    g.start_pc = {$urandom(), $urandom()} & ~64'h1;
    g.has_bq   = 1'b0;
    side_count[0] = 0;
    side_count[1] = 0;
    size = (forced.size() > 0) ? forced.size() : $urandom_range(1, SLOTS);
    branch_taken = 1'b0;
    alone = 1'b0;
    for (int k = 0; k < size && !branch_taken && !alone; k++) begin
      op_rec op;
      bit    is_forced;
      is_forced = forced.size() > 0;
      if (is_forced) begin
        op = forced.pop_front();
        op.seq  = next_seq++;
        op.slot = k;
      end else begin
        fu_e fu;
        fu = random_fu();
        if (fu == FU_BR && g.has_bq) fu = FU_ALU;
        op = new_op(fu, k);
        if (pct(2)) begin
          op.fu  = FU_NONE;
        end
        if (pct(1)) begin
          op.exc = 1'b1;
        end
        if ((op.fu == FU_SYS) || (op.fu == FU_LD && pct(5)) || op.exc) begin
          if (k != 0) begin
            break;
          end
          op.at_head = 1'b1;
          alone = 1'b1;
        end
        if (op.fu == FU_SYS) op.at_head = 1'b0;
        if (!shape_op(op)) begin
          release_sources(op);
          break;
        end
      end
      op.entered = (op.fu != FU_NONE) && !op.exc;

      // Steering
      if (op.fu inside {FU_MUL, FU_DIV, FU_SYS}) begin
        op.side = 1'b0;
      end else if (op.has_bq) begin
        op.side = (isu_idu_bq_free[0] > isu_idu_bq_free[1]) ? 1'b0 :
                  (isu_idu_bq_free[1] > isu_idu_bq_free[0]) ? 1'b1 : 1'($urandom_range(1));
      end else if (!is_forced) begin
        op.side = (side_count[0] > side_count[1]) ? 1'b1 :
                  (side_count[1] > side_count[0]) ? 1'b0 : 1'($urandom_range(1));
      end

      // Resources
      if (op.entered && (side_count[op.side] + 1 > int'(isu_idu_free[op.side]))) begin
        if (op.dst_valid) give_preg(op.dst_fp, op.pdst);
        release_sources(op);
        break;
      end
      if (op.has_bq && (isu_idu_bq_free[op.side] == 0)) begin
        if (op.dst_valid) give_preg(op.dst_fp, op.pdst);
        release_sources(op);
        break;
      end
      if (op.entered) side_count[op.side]++;

      if (op.has_bq) begin
        g.has_bq      = 1'b1;
        g.br_slot     = k;
        op.pred_taken = pct(40);
        op.pred_target = {$urandom(), $urandom()};
        op.meta       = {$urandom(), $urandom(), $urandom()};
        op.pc         = g.start_pc + vaddr_t'(2 * k);
        branch_taken  = op.pred_taken;
      end
      g.ops.push_back(op);
      if (op.exc || op.fu == FU_SYS) alone = 1'b1;
    end
    if (g.ops.size() == 0) return null;
    return g;
  endfunction

  // ==========================================================================
  // DRIVE HELPERS
  // ==========================================================================
  function automatic uop_t build_uop(op_rec op);
    uop_t u;
    u = '0;
    u.valid      = 1'b1;
    u.fu         = op.fu;
    u.op         = op.opcode;
    u.src1_valid = op.src_valid[0];
    u.src1       = '{is_fp: op.src_fp[0], idx: (op.psrc[0] == 0 && !op.src_fp[0]) ? 5'd0 : 5'd1};
    u.src2_valid = op.src_valid[1];
    u.src2       = '{is_fp: op.src_fp[1], idx: (op.psrc[1] == 0 && !op.src_fp[1]) ? 5'd0 : 5'd2};
    u.src3_valid = op.src_valid[2];
    u.src3       = '{is_fp: op.src_fp[2], idx: 5'd3};
    u.dst_valid  = op.dst_valid;
    u.dst        = '{is_fp: op.dst_fp, idx: 5'd4};
    u.pc_offset  = 4'(2 * op.slot);
    u.at_head    = op.at_head;
    u.exc.valid  = op.exc;
    u.exc.cause  = EXC_ILLEGAL;
    u.side       = op.side;
    return u;
  endfunction

  function automatic op_rec find_op(gct_tag_t gct, logic [SLOT_W-1:0] slot);
    foreach (live_ops[i]) begin
      if (!live_ops[i].removed && live_ops[i].gct == gct && live_ops[i].slot == int'(slot)) begin
        return live_ops[i];
      end
    end
    return null;
  endfunction

  function automatic op_rec find_any(gct_tag_t gct, logic [SLOT_W-1:0] slot);
    op_rec found;
    found = null;
    foreach (live_ops[i]) begin
      if (live_ops[i].gct == gct && live_ops[i].slot == int'(slot)) begin
        found = live_ops[i];
      end
    end
    return found;
  endfunction

  // ==========================================================================
  // ELIGIBILITY
  // ==========================================================================
  // Claims are visible to selections from the cycle after they were made
  function automatic bit claimed(ref int claims [int], input int slot_cycle);
    return claims.exists(slot_cycle) && (claims[slot_cycle] < now);
  endfunction

  function automatic bit div_in_flight(op_rec d, int t);
    if (d == null) return 1'b0;
    if (d.sel_last < 0 || d.sel_last > t - 1) return 1'b0;
    if (d.removed && d.removed_at <= t - 1) return 1'b0;
    if (d.announce >= 0 && d.announce <= t - 1) return 1'b0;
    if (d.sel_ok != d.sel_last && d.sel_last + 1 <= t - 1) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit recent_announce(ref int list [$], input int t);
    foreach (list[i]) begin
      if (list[i] == t || list[i] == t - 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A reject decided in cycle t does not take an op out of select. Its
  // sources count as ready here and rejected_now() tells whether the pick
  // is dropped.
  function automatic bit sources_ready(op_rec op, int t);
    for (int k = 0; k < 3; k++) begin
      if (op.src_valid[k] && op.producer[k] != null) begin
        op_rec p;
        p = op.producer[k];
        if (!p.value_ready(t) && !rejected_source(p, t)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Producer whose value the op saw, taken back by a reject decided in t:
  // a load rejected in t, or a single-cycle op selected in t-1 and killed in t
  function automatic bit rejected_source(op_rec p, int t);
    if (p.wake_class() == CLASS_LOAD) begin
      int e;
      e = p.enabling_event(t);
      return (e >= 0) && (p.event_time[e] + LAT_LOAD + 1 == t) && p.event_reject[e];
    end
    if (p.wake_class() == CLASS_ALU) begin
      return (p.sel_last == t - 1) && (p.killed_at == t);
    end
    return 1'b0;
  endfunction

  // Producer whose value the op saw and that a reject decided in t could
  // take back, whether or not it comes: a load whose data event is decided
  // in t, or a single-cycle op selected in t-1 in such a load's shadow
  function automatic bit decided_source(op_rec p, int t);
    if (p.wake_class() == CLASS_LOAD) begin
      int e;
      e = p.enabling_event(t);
      return (e >= 0) && (p.event_time[e] + LAT_LOAD + 1 == t);
    end
    if (p.wake_class() == CLASS_ALU) begin
      return (p.sel_last == t - 1) && p.held;
    end
    return 1'b0;
  endfunction

  function automatic bit decided_now(op_rec op, int t);
    for (int k = 0; k < 3; k++) begin
      if (op.src_valid[k] && op.producer[k] != null && decided_source(op.producer[k], t)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit rejected_now(op_rec op, int t);
    for (int k = 0; k < 3; k++) begin
      if (op.src_valid[k] && op.producer[k] != null && rejected_source(op.producer[k], t)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit eligible(op_rec op, int t, bit redirect_valid, int redirect_seq,
                                  bit flush_now);
    int slot_cycle;
    if (!op.entered || op.removed || op.d3_cycle < 0 || op.d3_cycle > t - 1) return 1'b0;
    if (flush_now) return 1'b0;
    if (redirect_valid && op.seq > redirect_seq) return 1'b0;
    if (op.sel_ok >= 0) return 1'b0;
    if (op.sel_last >= 0 && op.sel_last >= t - 1) return 1'b0;
    // Head-only ops follow the head tag of the previous cycle
    if ((op.at_head || op.fu == FU_SYS) && (gct_head_prev != op.gct)) return 1'b0;
    if (!sources_ready(op, t)) return 1'b0;
    unique case (op.port())
      TB_PORT_LS: begin
        if (lsu_isu_recycle[op.side].valid) return 1'b0;
      end
      TB_PORT_FX: begin
        if (op.side == 1'b0) begin
          bit busy;
          busy = div_in_flight(div_op, t);
          unique case (op.wake_class())
            CLASS_ALU: slot_cycle = t + LAT_ALU + 2;
            CLASS_MUL: slot_cycle = t + LAT_MUL + 2;
            default: slot_cycle = -1;
          endcase
          if (slot_cycle >= 0) begin
            if (claimed(fx0_claims, slot_cycle)) return 1'b0;
            if (busy && (claimed(fx0_claims, slot_cycle - 1) || claimed(fx0_claims, slot_cycle + 1)))
              return 1'b0;
          end
          if (op.wake_class() == CLASS_DIV && (busy || recent_announce(div_announces, t))) return 1'b0;
        end
      end
      default: begin
        bit busy;
        busy = div_in_flight(fdiv_op, t);
        unique case (op.wake_class())
          CLASS_FMISC: slot_cycle = t + LAT_FMISC + 2;
          CLASS_FMA: slot_cycle = t + LAT_FMA + 2;
          default: slot_cycle = -1;
        endcase
        if (slot_cycle >= 0) begin
          if (claimed(fp_claims, slot_cycle)) return 1'b0;
          if (busy && (claimed(fp_claims, slot_cycle - 1) || claimed(fp_claims, slot_cycle + 1)))
            return 1'b0;
        end
        if (op.wake_class() == CLASS_FDIV && (busy || recent_announce(fdiv_announces, t))) return 1'b0;
      end
    endcase
    return 1'b1;
  endfunction

  function automatic int port_index(op_rec op);
    unique case (op.port())
      TB_PORT_FX: return op.side ? 1 : 0;
      TB_PORT_LS: return op.side ? 3 : 2;
      default: return 4;
    endcase
  endfunction

  function automatic string explain(op_rec op, int t);
    string text;
    if (op == null) return "none";
    text = $sformatf("op %0d fu %s side %0d seq %0d d3 %0d sel %0d/%0d wake %s pdst %0d src %0d,%0d,%0d", op.id,
                     op.fu.name(), op.side, op.seq, op.d3_cycle, op.sel_last, op.sel_ok,
                     op.wake_class().name(), op.pdst, op.psrc[0], op.psrc[1], op.psrc[2]);
    for (int k = 0; k < 3; k++) begin
      if (op.src_valid[k] && op.producer[k] != null) begin
        text = {text, $sformatf(" src%0d<-op %0d(%s sel %0d ann %0d ready %0b)", k, op.producer[k].id,
                                op.producer[k].fu.name(), op.producer[k].sel_ok, op.producer[k].announce,
                                op.producer[k].value_ready(t))};
      end
    end
    text = {text, $sformatf(" claims t+2..6 %0b%0b%0b%0b%0b divbusy %0b",
                            claimed(fx0_claims, t + 2), claimed(fx0_claims, t + 3), claimed(fx0_claims, t + 4),
                            claimed(fx0_claims, t + 5), claimed(fx0_claims, t + 6), div_in_flight(div_op, t))};
    if (div_op != null) begin
      text = {text, $sformatf(" div op %0d sel %0d/%0d ann %0d removed %0b@%0d", div_op.id, div_op.sel_last,
                              div_op.sel_ok, div_op.announce, div_op.removed, div_op.removed_at)};
    end
    return text;
  endfunction

  function automatic void trace_cycle();
    string text;
    text = $sformatf("T %0d wake:", now);
    for (int b = 0; b < enc_isu_pkg::NUM_BUSES; b++) begin
      if (u_dut.wake[b].valid) text = {text, $sformatf(" b%0d=%s%0d/%h", b, u_dut.wake[b].is_fp ? "f" : "x",
                                                      u_dut.wake[b].preg, u_dut.wake[b].shadow)};
    end
    text = {text, $sformatf(" rej %b redir %0b flush %0b d3 %0b", lsu_isu_reject, fxu_redirect.valid,
                            gct_flush.valid, map_rename.valid)};
    if (map_rename.valid) begin
      foreach (map_rename.uop[k]) begin
        text = {text, $sformatf(" [%0d: s%0d %0d,%0d,%0d -> %0d]", k, map_rename.uop[k].uop.side,
                                map_rename.uop[k].psrc1, map_rename.uop[k].psrc2, map_rename.uop[k].psrc3,
                                map_rename.uop[k].pdst)};
      end
    end
    for (int p = 0; p < 5; p++) begin
      if (rf_op[p] != null) text = {text, $sformatf(" rf%0d=op%0d", p, rf_op[p].id)};
    end
    $display("%s", text);
  endfunction

  // Oldest eligible op for each port in the current cycle. When a reject
  // reaches it, the port takes instead the oldest eligible op that no
  // decision of this cycle reaches. The FP port does this on each side and
  // then takes the older of the two sides' picks.
  function automatic void compute_expect();
    int    redirect_seq;
    op_rec b;
    op_rec first [7];      // FX0, FX1, LS0, LS1, FP of side 0, FP of side 1
    op_rec second [7];
    redirect_seq = -1;
    if (fxu_redirect.valid) begin
      b = find_any(fxu_redirect.gct, fxu_redirect.slot);
      if (b != null) redirect_seq = b.seq;
    end
    for (int c = 0; c < 7; c++) begin
      first[c]  = null;
      second[c] = null;
    end
    foreach (live_ops[i]) begin
      op_rec op;
      op = live_ops[i];
      if (eligible(op, now, fxu_redirect.valid, redirect_seq, gct_flush.valid)) begin
        int c;
        c = port_index(op);
        if (c == 4) c = 5 + op.side;
        if (first[c] == null || op.older_than(first[c])) first[c] = op;
        if (!decided_now(op, now) && (second[c] == null || op.older_than(second[c]))) second[c] = op;
      end
    end
    for (int c = 0; c < 7; c++) begin
      if (first[c] != null && rejected_now(first[c], now)) begin
        stat_dropped++;
        if (second[c] != null) begin
          stat_replaced++;
          if (c == 0 || c == 1) stat_replaced_fx++;
          if (c == 2 || c == 3) stat_replaced_ls++;
          if (c >= 5) stat_replaced_fp++;
        end
        first[c] = second[c];
      end
    end
    for (int p = 0; p < 4; p++) expect_port[p] = first[p];
    expect_port[4] = first[5];
    if (first[6] != null && (first[5] == null || first[6].older_than(first[5]))) expect_port[4] = first[6];
  endfunction

  // ==========================================================================
  // OBSERVE ISSUE (RF)
  // ==========================================================================
  function automatic issue_t port_issue(int p);
    unique case (p)
      0: return isu_fx_issue[0];
      1: return isu_fx_issue[1];
      2: return isu_ls_issue[0];
      3: return isu_ls_issue[1];
      default: return isu_fp_issue;
    endcase
  endfunction

  function automatic bit port_kill(int p);
    unique case (p)
      0: return isu_fx_kill[0];
      1: return isu_fx_kill[1];
      2: return isu_ls_kill[0];
      3: return isu_ls_kill[1];
      default: return isu_fp_kill;
    endcase
  endfunction

  // Selected last cycle: compare with the model's choice, then record
  function automatic void check_selection();
    for (int p = 0; p < 5; p++) begin
      issue_t iss;
      op_rec  op;
      iss = port_issue(p);
      rf_op[p] = null;
      if (!iss.valid) begin
        if (expect_port[p] != null) begin
          fail($sformatf("port %0d issued nothing, expected op %0d (fu %s)", p, expect_port[p].id,
                         expect_port[p].fu.name()));
        end
        continue;
      end
      op = find_any(iss.rop.gct, iss.rop.slot);
      if (op == null) begin
        fail($sformatf("port %0d issued unknown op gct %0d slot %0d", p, iss.rop.gct, iss.rop.slot));
        continue;
      end
      if (expect_port[p] != op) begin
        fail($sformatf("port %0d issued op %0d (fu %s), expected %0d", p, op.id, op.fu.name(),
                       (expect_port[p] == null) ? -1 : expect_port[p].id));
        if (debug) begin
          $display("  issued:   %s", explain(op, now - 1));
          $display("  expected: %s", explain(expect_port[p], now - 1));
        end
      end
      if (iss.rop.pdst != preg_t'(op.pdst) && op.dst_valid) fail("issued payload has a wrong pdst");
      if (op.has_bq) begin
        if (iss.pred_taken != op.pred_taken || iss.pred_target != op.pred_target ||
            iss.meta != op.meta) begin
          fail($sformatf("branch op %0d issued with a wrong prediction", op.id));
          if (debug) begin
            $display("  bq %0d.%0d issues %0d kills %0d resolved %0b: got %0b %h, expected %0b %h", op.bq_id.side,
                     op.bq_id.idx, op.issues, op.kills, op.resolved, iss.pred_taken, iss.pred_target,
                     op.pred_taken, op.pred_target);
            $display("  %s", explain(op, now - 1));
            $display("  issued fu %s op %0d gct %0d slot %0d, model op %0d gct %0d", iss.rop.uop.fu.name(),
                     iss.rop.uop.op, iss.rop.gct, iss.rop.slot, op.opcode, op.gct);
          end
        end
      end
      if (op.sel_ok >= 0) fail($sformatf("op %0d issued twice", op.id));
      rf_op[p] = op;
      op.sel_last   = now - 1;
      op.rf_pending = 1'b1;
      op.issues++;
      stat_issue++;

      // Write-port claims are made at select, killed or not
      if (p == 0) begin
        int w;
        w = -1;
        if (op.wake_class() == CLASS_ALU) w = now - 1 + LAT_ALU + 2;
        if (op.wake_class() == CLASS_MUL) w = now - 1 + LAT_MUL + 2;
        if (w >= 0) begin
          if (fx0_claims.exists(w)) fail($sformatf("FX0 write port claimed twice for cycle %0d", w));
          fx0_claims[w] = now - 1;
        end
        if (op.wake_class() == CLASS_DIV) div_op = op;
      end
      if (p == 4) begin
        int w;
        w = -1;
        if (op.wake_class() == CLASS_FMISC) w = now - 1 + LAT_FMISC + 2;
        if (op.wake_class() == CLASS_FMA) w = now - 1 + LAT_FMA + 2;
        if (w >= 0) begin
          if (fp_claims.exists(w)) fail($sformatf("FP write port claimed twice for cycle %0d", w));
          fp_claims[w] = now - 1;
        end
        if (op.wake_class() == CLASS_FDIV) fdiv_op = op;
      end

      // Held until RF when it consumed a load speculatively
      op.held = 1'b0;
      for (int k = 0; k < 3; k++) begin
        op_rec pr;
        pr = op.producer[k];
        if (op.src_valid[k] && pr != null && pr.wake_class() == CLASS_LOAD) begin
          int e;
          e = pr.enabling_event(now - 1);
          if (e >= 0 && pr.event_time[e] + LAT_LOAD == now - 1) op.held = 1'b1;
        end
      end
      if (!op.held) op.free_at = now - 1;
    end
  endfunction

  // Kill check and the stale-operand check, once this cycle's rejects are known
  function automatic void check_rf();
    for (int p = 0; p < 5; p++) begin
      op_rec op;
      bit    expect_kill;
      bit    stale;
      op = rf_op[p];
      if (op == null) continue;
      expect_kill = 1'b0;
      stale = 1'b0;
      for (int k = 0; k < 3; k++) begin
        op_rec pr;
        pr = op.producer[k];
        if (op.src_valid[k] && pr != null) begin
          if (!pr.value_ready(now - 1)) stale = 1'b1;
          if (pr.wake_class() == CLASS_LOAD) begin
            int e;
            e = pr.enabling_event(now - 1);
            if (e >= 0 && pr.event_time[e] + LAT_LOAD + 1 == now && pr.event_reject[e]) expect_kill = 1'b1;
          end
        end
      end
      if (port_kill(p) != expect_kill) begin
        fail($sformatf("port %0d op %0d kill %0b, expected %0b", p, op.id, port_kill(p), expect_kill));
      end
      op.rf_pending = 1'b0;
      if (port_kill(p)) begin
        op.kills++;
        op.killed_at = now;
        stat_kill++;
        if (op.held) op.free_at = -1;
      end else begin
        if (stale || expect_kill) begin
          fail($sformatf("op %0d reaches EX with a stale operand", op.id));
        end
        op.sel_ok = now - 1;
        if (op.held) op.free_at = now;
        if (op.fu == FU_LD) begin
          op.event_time.push_back(now - 1);
          op.event_reject.push_back(1'b0);
          op.event_decided.push_back(1'b0);
        end
        if (op.has_bq && p < 2) resolve_next[p] = op;
      end
    end
  endfunction

  // ==========================================================================
  // CYCLE INPUTS
  // ==========================================================================
  function automatic void remove_op(op_rec op);
    if (op.removed) return;
    op.removed    = 1'b1;
    op.removed_at = now;
    if (op.dst_valid) give_preg(op.dst_fp, op.pdst);
    release_sources(op);
  endfunction

  function automatic void do_flush();
    foreach (live_ops[i]) remove_op(live_ops[i]);
    live_ops.delete();
    gct_q.delete();
    for (int s = 0; s < 2; s++) begin
      bq_head[s] = 0;
      bq_tail[s] = 0;
      bq_count[s] = 0;
      recycle_q[s].delete();
      recycle_at[s].delete();
      resolve_next[s] = null;
    end
    redirect_cands.delete();
    div_ready_at = -1;
    fdiv_ready_at = -1;
    stat_flush++;
  endfunction

  function automatic void do_redirect(op_rec br);
    int drop [2];
    drop[0] = 0;
    drop[1] = 0;
    foreach (live_ops[i]) begin
      if (live_ops[i].seq > br.seq && !live_ops[i].removed) begin
        remove_op(live_ops[i]);
      end
    end
    // Branch-queue entries of removed branches are the youngest of each side
    for (int s = 0; s < 2; s++) begin
      while (bq_count[s] > 0) begin
        int last;
        last = (bq_tail[s] + BQ_DEPTH - 1) % BQ_DEPTH;
        if (bq_entry[s][last] != null && bq_entry[s][last].removed) begin
          bq_tail[s] = last;
          bq_count[s]--;
        end else begin
          break;
        end
      end
    end
    while (gct_q.size() > 0 && gct_q[$].ops[0].seq > br.seq) begin
      void'(gct_q.pop_back());
    end
    foreach (gct_q[i]) begin
      while (gct_q[i].ops.size() > 0 && gct_q[i].ops[$].removed) void'(gct_q[i].ops.pop_back());
    end
    gct_tail = gct_next(br.gct);
    stat_redirect++;
  endfunction

  function automatic bit group_finished(grp_rec g);
    foreach (g.ops[i]) begin
      if (g.ops[i].entered && !g.ops[i].finished) return 1'b0;
    end
    return g.in_d3;
  endfunction

  function automatic void update_finished();
    foreach (live_ops[i]) begin
      op_rec op;
      op = live_ops[i];
      if (op.removed || op.finished || op.sel_ok < 0) continue;
      unique case (op.wake_class())
        CLASS_LOAD: begin
          int e;
          e = op.event_time.size() - 1;
          if (op.event_decided[e] && !op.event_reject[e]) op.finished = 1'b1;
        end
        CLASS_DIV, CLASS_FDIV: if (op.announce >= 0 && now >= op.announce + 2) op.finished = 1'b1;
        default: if (now >= op.sel_ok + 6) op.finished = 1'b1;
      endcase
      if (op.fu == FU_LD && !op.dst_valid) op.finished = 1'b1;
    end
  endfunction

  // Drive everything the ISU sees in this cycle
  function automatic void drive_inputs();
    op_rec   br;
    bit      flush_now;
    gct_flush       = '0;
    fxu_redirect    = '0;
    gct_complete    = '0;
    idu_dispatch    = '0;
    map_rename      = '0;
    fxu_isu_wakeup  = '0;
    fpu_isu_wakeup  = '0;
    lsu_isu_recycle = '0;
    lsu_isu_reject  = '0;
    fxu_isu_resolve = '0;

    // Load rejects in A3
    foreach (live_ops[i]) begin
      op_rec op;
      op = live_ops[i];
      if (op.removed || op.fu != FU_LD) continue;
      foreach (op.event_time[e]) begin
        if (!op.event_decided[e] && op.event_time[e] + LAT_LOAD + 1 == now) begin
          bit rej;
          int pipe;
          rej = (op.force_rejects > 0) || (op != review_load && pct(pct_reject));
          if (op.force_rejects > 0) op.force_rejects--;
          pipe = op.side;
          if (lsu_isu_reject[pipe]) rej = 1'b0;
          op.event_decided[e] = 1'b1;
          op.event_reject[e]  = rej;
          if (rej) begin
            lsu_isu_reject[pipe] = 1'b1;
            stat_reject++;
            recycle_q[pipe].push_back(op);
            recycle_at[pipe].push_back(now + $urandom_range(1, 12));
          end
        end
      end
    end

    // Recycles from the LQ, and walker reads
    for (int p = 0; p < 2; p++) begin
      if (recycle_q[p].size() > 0 && recycle_at[p][0] <= now) begin
        op_rec op;
        op = recycle_q[p].pop_front();
        void'(recycle_at[p].pop_front());
        if (!op.removed) begin
          lsu_isu_recycle[p].valid     = 1'b1;
          lsu_isu_recycle[p].dst_valid = op.dst_valid;
          lsu_isu_recycle[p].is_fp     = op.dst_fp;
          lsu_isu_recycle[p].pdst      = preg_t'(op.pdst);
          op.event_time.push_back(now);
          op.event_reject.push_back(1'b0);
          op.event_decided.push_back(1'b0);
          stat_recycle++;
        end
      end else if (p == 1 && pct(pct_walker)) begin
        lsu_isu_recycle[p].valid = 1'b1;
      end
    end

    // Divider announcements, WAKE_AHEAD before the write into a free slot
    if (div_op != null && !div_op.removed && div_op.sel_ok >= 0 && div_op.announce < 0) begin
      if (div_ready_at < 0) div_ready_at = now + $urandom_range(3, 19);
      if (now >= div_ready_at && !fx0_claims.exists(now + WAKE_AHEAD)) begin
        fxu_isu_wakeup.valid = 1'b1;
        fxu_isu_wakeup.is_fp = 1'b0;
        fxu_isu_wakeup.preg  = div_op.dst_valid ? preg_t'(div_op.pdst) : '0;
        fx0_claims[now + WAKE_AHEAD] = now;
        div_op.announce = now;
        div_announces.push_back(now);
        div_ready_at = -1;
      end
    end
    if (fdiv_op != null && !fdiv_op.removed && fdiv_op.sel_ok >= 0 && fdiv_op.announce < 0) begin
      if (fdiv_ready_at < 0) fdiv_ready_at = now + $urandom_range(3, 20);
      if (now >= fdiv_ready_at && !fp_claims.exists(now + WAKE_AHEAD)) begin
        fpu_isu_wakeup.valid = 1'b1;
        fpu_isu_wakeup.is_fp = 1'b1;
        fpu_isu_wakeup.preg  = preg_t'(fdiv_op.pdst);
        fp_claims[now + WAKE_AHEAD] = now;
        fdiv_op.announce = now;
        fdiv_announces.push_back(now);
        fdiv_ready_at = -1;
      end
    end

    // Branch outcome in EX; a mispredict redirects in the next cycle
    br = null;
    foreach (redirect_cands[i]) begin
      if (!redirect_cands[i].removed && (br == null || redirect_cands[i].older_than(br))) begin
        br = redirect_cands[i];
      end
    end
    redirect_cands.delete();
    for (int f = 0; f < 2; f++) begin
      op_rec op;
      op = resolve_next[f];
      resolve_next[f] = null;
      if (op == null || op.removed) continue;
      op.resolved   = 1'b1;
      op.mispredict = pct(pct_mispredict);
      op.taken      = op.mispredict ? !op.pred_taken : op.pred_taken;
      op.target     = {$urandom(), $urandom()};
      fxu_isu_resolve[f].valid      = 1'b1;
      fxu_isu_resolve[f].bq_id      = op.bq_id;
      fxu_isu_resolve[f].taken      = op.taken;
      fxu_isu_resolve[f].target     = op.target;
      fxu_isu_resolve[f].mispredict = op.mispredict;
      if (op.mispredict) redirect_cands.push_back(op);
    end

    flush_now = (flush_period > 0) && (now >= next_flush) && (br == null);
    if (flush_now) begin
      next_flush = now + flush_period / 2 + $urandom_range(flush_period);
      gct_flush.valid = 1'b1;
      gct_flush.kind  = FLUSH_TRAP;
    end else if (br != null) begin
      fxu_redirect.valid = 1'b1;
      fxu_redirect.gct   = br.gct;
      fxu_redirect.slot  = SLOT_W'(br.slot);
      fxu_redirect.bq_id = br.bq_id;
    end

    // Completion of the head group
    gct_head_prev = gct_head;
    gct_head = (gct_q.size() > 0) ? gct_q[0].gct : gct_tail;
    if (gct_q.size() > 0 && group_finished(gct_q[0])) begin
      grp_rec g;
      g = gct_q[0];
      gct_complete.valid = 1'b1;
      gct_complete.gct   = g.gct;
      if (g.has_bq && g.ops.size() > g.br_slot && !g.ops[g.br_slot].removed) begin
        op_rec b;
        b = g.ops[g.br_slot];
        gct_complete.has_branch = 1'b1;
        gct_complete.bq_id      = b.bq_id;
        if (int'(b.bq_id.idx) != bq_head[b.bq_id.side]) fail("completing branch is not at its queue head");
        bq_head[b.bq_id.side] = (bq_head[b.bq_id.side] + 1) % BQ_DEPTH;
        bq_count[b.bq_id.side]--;
        expect_train_valid = 1'b1;
        expect_train = '0;
        expect_train.valid      = 1'b1;
        expect_train.pc         = b.pc;
        expect_train.kind       = b.kind;
        expect_train.taken      = b.taken;
        // A branch released without an outcome trains with target 0
        expect_train.target     = b.resolved ? b.target : '0;
        expect_train.mispredict = b.mispredict;
        expect_train.meta       = b.meta;
      end
      // Every op of a completing group reached EX exactly once
      foreach (g.ops[i]) begin
        if (g.ops[i].entered && !g.ops[i].removed && (g.ops[i].issues != g.ops[i].kills + 1)) begin
          fail($sformatf("op %0d completes after %0d issues and %0d kills", g.ops[i].id, g.ops[i].issues,
                         g.ops[i].kills));
        end
      end
      foreach (g.ops[i]) begin
        release_sources(g.ops[i]);
        if (g.ops[i].dst_valid && g.ops[i].entered) settle_preg(g.ops[i].dst_fp, g.ops[i].pdst);
        else if (g.ops[i].dst_valid) give_preg(g.ops[i].dst_fp, g.ops[i].pdst);
        g.ops[i].removed = 1'b1;
        g.ops[i].removed_at = now;
      end
      void'(gct_q.pop_front());
      groups_done++;
      last_progress = now;
    end

    // D3: write the group dispatched last cycle
    if (d3_group != null) begin
      // Like the map, keep the dropped group's tag on the bus with the valid
      // low, since the ISU writes its payload row regardless
      if (gct_flush.valid || fxu_redirect.valid) begin
        map_rename.gct = d3_group.gct;
        d3_group = null;
      end else begin
        map_rename.valid    = 1'b1;
        map_rename.gct      = d3_group.gct;
        map_rename.start_pc = d3_group.start_pc;
        map_rename.br.valid = d3_group.has_bq;
        if (d3_group.has_bq) begin
          op_rec b;
          b = d3_group.ops[d3_group.br_slot];
          map_rename.br.slot        = SLOT_W'(d3_group.br_slot);
          map_rename.br.kind        = b.kind;
          map_rename.br.pred_taken  = b.pred_taken;
          map_rename.br.pred_target = b.pred_target;
          map_rename.br.meta        = b.meta;
        end
        foreach (d3_group.ops[k]) begin
          op_rec op;
          op = d3_group.ops[k];
          map_rename.uop[k].uop   = build_uop(op);
          map_rename.uop[k].gct   = d3_group.gct;
          map_rename.uop[k].slot  = SLOT_W'(k);
          map_rename.uop[k].psrc1 = preg_t'(op.psrc[0]);
          map_rename.uop[k].psrc2 = preg_t'(op.psrc[1]);
          map_rename.uop[k].psrc3 = preg_t'(op.psrc[2]);
          map_rename.uop[k].pdst  = preg_t'(op.pdst);
          map_rename.uop[k].bq_id = op.bq_id;
          if (op.entered) op.d3_cycle = now;
        end
        d3_group.in_d3 = 1'b1;
      end
    end
    if (gct_flush.valid) begin
      do_flush();
    end else if (fxu_redirect.valid) begin
      do_redirect(br);
    end
  endfunction

  // Reset in mid-traffic: the model starts over like the DUT
  function automatic void model_reset();
    do_flush();
    fx0_claims.delete();
    fp_claims.delete();
    div_announces.delete();
    fdiv_announces.delete();
    div_op = null;
    fdiv_op = null;
    d3_group = null;
    g2_pending[0] = 0;
    g2_pending[1] = 0;
    expect_train_valid = 1'b0;
    gct_tail = '0;
    gct_head_prev = '0;
    for (int p = 0; p < 5; p++) begin
      expect_port[p] = null;
      rf_op[p] = null;
    end
    gct_flush       = '0;
    fxu_redirect    = '0;
    gct_head        = '0;
    gct_complete    = '0;
    idu_dispatch    = '0;
    map_rename      = '0;
    fxu_isu_wakeup  = '0;
    fpu_isu_wakeup  = '0;
    lsu_isu_recycle = '0;
    lsu_isu_reject  = '0;
    fxu_isu_resolve = '0;
    stat_reset++;
  endfunction

  // G2: dispatch a new group
  // The directed review case runs alone until the first pass of its load is
  // decided, so no other op takes the consumer's port or write slot
  function automatic bit review_alone();
    if (review_load == null || review_load.removed) return 1'b0;
    if (review_load.event_time.size() == 0) return 1'b1;
    return now <= review_load.event_time[0] + LAT_LOAD + 1;
  endfunction

  function automatic void dispatch(ref op_rec forced [$]);
    grp_rec g;
    d3_group = null;
    g2_pending[0] = 0;
    g2_pending[1] = 0;
    if (gct_flush.valid || fxu_redirect.valid) return;
    if (gct_q.size() >= GCT_DEPTH) return;
    if (forced.size() == 0 && (groups_sent >= groups_to_send || !pct(pct_dispatch))) return;
    if (forced.size() == 0 && review_alone()) return;
    if (int_free.size() < 4 || fp_free.size() < 4) return;
    g = make_group(forced);
    if (g == null) return;
    g.gct = gct_tail;
    gct_tail = gct_next(gct_tail);
    foreach (g.ops[k]) begin
      op_rec op;
      op = g.ops[k];
      op.gct = g.gct;
      if (op.has_bq) begin
        if (int'(isu_map_bq_tail[op.side]) != bq_tail[op.side]) begin
          fail($sformatf("branch-queue tail %0d on side %0d, expected %0d",
                         isu_map_bq_tail[op.side], op.side, bq_tail[op.side]));
        end
        op.bq_id.side = op.side;
        op.bq_id.idx  = BQ_IDX_W'(bq_tail[op.side]);
        bq_entry[op.side][bq_tail[op.side]] = op;
        bq_tail[op.side] = (bq_tail[op.side] + 1) % BQ_DEPTH;
        bq_count[op.side]++;
      end
      if (op.entered) g2_pending[op.side]++;
      if (!op.entered) op.finished = 1'b1;
      live_ops.push_back(op);
    end
    idu_dispatch.valid    = 1'b1;
    idu_dispatch.start_pc = g.start_pc;
    idu_dispatch.br.valid = g.has_bq;
    idu_dispatch.br.slot  = SLOT_W'(g.br_slot);
    foreach (g.ops[k]) idu_dispatch.uop[k] = build_uop(g.ops[k]);
    gct_q.push_back(g);
    d3_group = g;
    groups_sent++;
  endfunction

  // ==========================================================================
  // REGISTERED OUTPUT CHECKS
  // ==========================================================================
  function automatic void check_counts();
    for (int s = 0; s < 2; s++) begin
      int used;
      used = 0;
      foreach (live_ops[i]) begin
        op_rec op;
        op = live_ops[i];
        if (!op.entered || op.side != s || op.d3_cycle < 0 || op.d3_cycle > now - 1) continue;
        if (op.removed && op.removed_at <= now - 1) continue;
        if (op.free_at >= 0 && op.free_at <= now - 1) continue;
        used++;
      end
      if (int'(isu_idu_free[s]) != ISU_DEPTH - used - g2_pending[s]) begin
        fail($sformatf("side %0d free %0d, expected %0d", s, isu_idu_free[s],
                       ISU_DEPTH - used - g2_pending[s]));
      end
      if (int'(isu_idu_bq_free[s]) != BQ_DEPTH - bq_count[s]) begin
        fail($sformatf("side %0d branch-queue free %0d, expected %0d", s, isu_idu_bq_free[s],
                       BQ_DEPTH - bq_count[s]));
      end
    end
    if (expect_train_valid) begin
      if (isu_bpu_train != expect_train) fail("branch training differs from the model");
      stat_train++;
    end else if (isu_bpu_train.valid) begin
      fail("branch training without a completing branch");
    end
    expect_train_valid = 1'b0;
  endfunction

  // Completed and removed ops leave the model once nothing refers to them
  function automatic void prune();
    op_rec keep [$];
    foreach (live_ops[i]) begin
      if (!(live_ops[i].removed && live_ops[i].removed_at < now - 8)) keep.push_back(live_ops[i]);
    end
    live_ops = keep;
  endfunction

  // ==========================================================================
  // DIRECTED CASE: REVIEW FINDING 2
  // ==========================================================================
  // A load is rejected; its consumer issued at t+4 is killed in RF, and the
  // consumer's consumer, woken at t+4, must not issue before the reissue.

  function automatic void build_review2(ref op_rec forced [$]);
    review_load = new_op(FU_LD, 0);
    review_load.src_valid[0] = 1'b1;
    review_load.psrc[0] = 0;
    review_load.dst_valid = 1'b1;
    review_load.pdst = take_preg(1'b0);
    review_load.side = 1'b0;
    review_load.force_rejects = 1;
    review_mid = new_op(FU_ALU, 1);
    review_mid.src_valid[0] = 1'b1;
    review_mid.producer[0] = review_load;
    review_mid.psrc[0] = review_load.pdst;
    review_mid.dst_valid = 1'b1;
    review_mid.pdst = take_preg(1'b0);
    review_mid.side = 1'b0;
    review_last = new_op(FU_ALU, 2);
    review_last.src_valid[0] = 1'b1;
    review_last.producer[0] = review_mid;
    review_last.psrc[0] = review_mid.pdst;
    review_last.dst_valid = 1'b1;
    review_last.pdst = take_preg(1'b0);
    review_last.side = 1'b1;
    refs[0][0]++;
    refs[0][review_load.pdst]++;
    refs[0][review_mid.pdst]++;
    forced.push_back(review_load);
    forced.push_back(review_mid);
    forced.push_back(review_last);
  endfunction

  function automatic void check_review2();
    int load_issue;
    int recycle_time;
    if (review_load == null) return;
    if (review_load.event_time.size() < 2 || review_last.sel_ok < 0) begin
      fail("review case did not run to the end");
      return;
    end
    if (debug) begin
      $display("  load events %p rejects %p", review_load.event_time, review_load.event_reject);
      $display("  mid: %s kills %0d", explain(review_mid, now), review_mid.kills);
      $display("  last: %s issues %0d", explain(review_last, now), review_last.issues);
    end
    load_issue   = review_load.event_time[0];
    recycle_time = review_load.event_time[1];
    if (review_mid.kills != 1) fail("review case: the load's consumer was not killed exactly once");
    if (review_last.issues != 1) fail("review case: the second consumer issued more than once");
    if (review_last.sel_ok < recycle_time + LAT_LOAD + LAT_ALU) begin
      fail("review case: the second consumer issued before the reissued load could feed it");
    end
    if (review_mid.sel_last == load_issue + LAT_LOAD) fail("review case: consumer was reselected too early");
    stat_review2++;
  endfunction

  // ==========================================================================
  // MAIN
  // ==========================================================================
  op_rec forced [$];

  // Knobs of one named test; returns 0 for an unknown name
  function automatic bit set_knobs(string name);
    groups_to_send = 3000;
    pct_load = 20;
    pct_store = 10;
    pct_fp = 15;
    pct_mul = 6;
    pct_div = 2;
    pct_branch = 12;
    pct_sys = 1;
    pct_reject = 15;
    pct_mispredict = 5;
    flush_period = 0;
    pct_dispatch = 80;
    pct_walker = 2;
    reset_period = 0;
    unique case (name)
      "review2": begin
        groups_to_send = 400;
      end
      "alu": begin
        pct_load = 0;
        pct_store = 0;
        pct_fp = 0;
        pct_mul = 15;
        pct_div = 4;
        pct_reject = 0;
        pct_mispredict = 0;
        pct_walker = 0;
      end
      "load": begin
        pct_load = 45;
        pct_store = 15;
        pct_fp = 5;
        pct_reject = 35;
        pct_mispredict = 0;
      end
      "fp": begin
        pct_load = 15;
        pct_fp = 55;
        pct_store = 10;
        pct_reject = 10;
      end
      "flush": begin
        pct_mispredict = 25;
        flush_period = 400;
      end
      "full": begin
        pct_dispatch = 100;
        pct_div = 6;
        pct_load = 35;
        pct_reject = 30;
      end
      "reset": begin
        pct_mispredict = 10;
        reset_period = 700;
      end
      "replace": begin
        pct_dispatch = 100;
        pct_load = 40;
        pct_fp = 25;
        pct_reject = 50;
        pct_mispredict = 2;
      end
      "mix": ;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Reset with one cycle of traffic-free inputs, then release between edges
  task automatic pulse_reset();
    rst_n = 1'b0;
    model_reset();
    @(posedge clk);
    now++;
    #1;
    if (isu_fx_issue[0].valid || isu_fx_issue[1].valid || isu_ls_issue[0].valid ||
        isu_ls_issue[1].valid || isu_fp_issue.valid || isu_bpu_train.valid) begin
      fail("issue or training output during reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    last_progress = now;
  endtask

  task automatic run_test(string name);
    int errors_before;
    int start_cycle;
    errors_before = errors;
    start_cycle = now;
    void'(set_knobs(name));
    stat_issue = 0;
    stat_kill = 0;
    stat_reject = 0;
    stat_dropped = 0;
    stat_replaced = 0;
    stat_replaced_fx = 0;
    stat_replaced_ls = 0;
    stat_replaced_fp = 0;
    stat_recycle = 0;
    stat_redirect = 0;
    stat_flush = 0;
    stat_train = 0;
    stat_reset = 0;
    groups_sent = 0;
    groups_done = 0;
    review_load = null;
    pulse_reset();
    stat_reset = 0;
    stat_flush = 0;
    next_flush = now + flush_period;
    if (name == "review2") build_review2(forced);

    while (1) begin
      @(posedge clk);
      now++;
      #1;
      check_selection();
      check_counts();
      drive_inputs();
      dispatch(forced);
      update_finished();
      #1;
      check_rf();
      compute_expect();
      if (trace_from >= 0 && now >= trace_from && now <= trace_from + 40) trace_cycle();
      if (reset_period > 0 && (now % reset_period) == 0 && groups_sent < groups_to_send) begin
        pulse_reset();
      end
      prune();

      if (groups_sent >= groups_to_send && gct_q.size() == 0 && d3_group == null) break;
      if (now - last_progress > STALL_LIMIT) begin
        fail($sformatf("no group completed for %0d cycles", STALL_LIMIT));
        break;
      end
      if (now > MAX_CYCLES) begin
        fail("cycle limit reached");
        break;
      end
      if (errors > 50) break;
    end

    if (name == "review2") check_review2();
    // Rejects must have met picks that another op of the port replaced
    if (name == "replace" && (stat_replaced_fx == 0 || stat_replaced_ls == 0 || stat_replaced_fp == 0)) begin
      fail("replace test: a port class never replaced a rejected pick");
    end
    $display("%s cycles %0d groups %0d issues %0d kills %0d rejects %0d rejected picks %0d replaced %0d (fx %0d ls %0d fp %0d) recycles %0d redirects %0d flushes %0d trains %0d resets %0d errors %0d",
             name, now - start_cycle, groups_done, stat_issue, stat_kill, stat_reject, stat_dropped, stat_replaced,
             stat_replaced_fx, stat_replaced_ls, stat_replaced_fp, stat_recycle, stat_redirect,
             stat_flush - stat_reset, stat_train, stat_reset, errors - errors_before);
  endtask

  // Cycle watchdog, independent of the test loop
  initial begin
    repeat (MAX_CYCLES * 10) @(posedge clk);
    $error("watchdog: simulation did not finish");
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    string tests [$];
    // Without +seed the simulator's own seed drives the stimulus
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end else begin
      seed = -1;
    end
    debug = $test$plusargs("debug");
    if (!$value$plusargs("trace=%d", trace_from)) trace_from = -1;
    if ($value$plusargs("test=%s", test_name)) begin
      tests.push_back(test_name);
    end else begin
      tests = '{"review2", "alu", "load", "fp", "flush", "full", "reset", "replace", "mix"};
    end
    foreach (tests[i]) begin
      if (!set_knobs(tests[i])) begin
        $display("unknown test %s", tests[i]);
        $display("TEST FAILED");
        $finish;
      end
    end
    $display("seed %0d", seed);

    for (int r = 1; r < 32; r++) int_settled.push_back(r);
    for (int r = 32; r < NUM_PREG_INT; r++) int_free.push_back(r);
    for (int r = 0; r < 32; r++) fp_settled.push_back(r);
    for (int r = 32; r < NUM_PREG_FP; r++) fp_free.push_back(r);
    div_ready_at = -1;
    fdiv_ready_at = -1;
    now = 0;
    rst_n = 1'b0;
    model_reset();
    repeat (2) @(posedge clk);

    foreach (tests[i]) begin
      run_test(tests[i]);
      if (errors > 50) break;
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

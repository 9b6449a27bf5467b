// Random dispatch, completion, mispredict, flush and reset streams against the mapper model.
module tb_map;

  import enc_pkg::*;
  import map_model_pkg::*;

  // ==========================================================================
  // SETTINGS
  // ==========================================================================
  localparam int unsigned CYCLES        = 20000;
  localparam int unsigned WATCHDOG      = CYCLES + 2000;
  localparam int unsigned PHASE_CYCLES  = 400;
  localparam int unsigned RESET_AT      = CYCLES / 2;
  localparam int          INT_FREE_REGS = NUM_PREG_INT - 32;
  localparam int          FP_FREE_REGS  = NUM_PREG_FP - 32;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                               clk;
  logic                               rst_n;
  flush_t                             gct_flush;
  redirect_t                          fxu_redirect;
  disp_group_t                        idu_dispatch;
  gct_tag_t                           gct_map_tail;
  lsq_id_t                            lq_tail;
  lsq_id_t                            sq_tail;
  logic [ISU_SIDES-1:0][BQ_IDX_W-1:0] bq_tail;
  logic [PREG_W-1:0]                  free_int;
  logic [PREG_W-1:0]                  free_fp;
  ren_group_t                         map_rename;
  complete_t                          gct_complete;

  enc_map u_dut (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .gct_flush_i        (gct_flush),
    .fxu_redirect_i     (fxu_redirect),
    .idu_dispatch_i     (idu_dispatch),
    .gct_map_tail_i     (gct_map_tail),
    .lsu_map_lq_tail_i  (lq_tail),
    .lsu_map_sq_tail_i  (sq_tail),
    .isu_map_bq_tail_i  (bq_tail),
    .map_idu_free_int_o (free_int),
    .map_idu_free_fp_o  (free_fp),
    .map_rename_o       (map_rename),
    .gct_complete_i     (gct_complete)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // TESTBENCH STATE
  // ==========================================================================
  map_model   model;
  int         cycle;
  int         errors;
  gct_tag_t   tail_tag;
  logic [5:0] bq_used [2];
  bit         redirect_last;
  bit         expect_valid;
  ren_group_t expect_ren;
  int         expect_psrc [3][3];
  int         complete_pct;
  int         redirect_pct;
  int         flush_pct;
  bit         dense;
  bit         in_reset;

  // Scenario counts
  int n_dispatch;
  int n_complete;
  int n_redirect;
  int n_flush;
  int n_dispatch_after_redirect;
  int n_back_to_back_redirect;
  int n_complete_with_redirect;
  int n_complete_with_flush;
  int n_intra_dependence;
  int n_own_destination;
  int n_int_full;
  int n_resets;

  // ==========================================================================
  // GENERATION
  // ==========================================================================
  function automatic lreg_t pick_reg(bit is_fp);
    lreg_t r;
    r.is_fp = is_fp;
    if ($urandom_range(0, 1) == 0) r.idx = 5'($urandom_range(0, 4));
    else r.idx = 5'($urandom_range(0, 31));
    return r;
  endfunction

  function automatic uop_t make_uop(fu_e fu, bit first, bit side);
    uop_t u;
    u            = '0;
    u.valid      = 1'b1;
    u.fu         = fu;
    u.first      = first;
    u.side       = side;
    u.src1_valid = 1'($urandom_range(0, 3) != 0);
    u.src1       = pick_reg(fu inside {FU_FMA, FU_FDIV});
    u.src2_valid = 1'($urandom_range(0, 1));
    u.src2       = pick_reg(fu inside {FU_FMA, FU_FDIV});
    u.src3_valid = (fu == FU_FMA) ? 1'($urandom_range(0, 1)) : 1'b0;
    u.src3       = pick_reg(1'b1);
    u.dst        = pick_reg(fu inside {FU_FMA, FU_FDIV} ||
                            (fu == FU_LD && $urandom_range(0, 3) == 0));
    u.dst_valid  = (fu inside {FU_ALU, FU_MUL, FU_LD, FU_FMA, FU_FDIV}) &&
                   (u.dst.is_fp || u.dst.idx != 0);
    return u;
  endfunction

  function automatic disp_group_t make_group(bit all_alu);
    disp_group_t g;
    int          k;
    int          kind;
    bit          side;
    g          = '0;
    g.valid    = 1'b1;
    g.start_pc = {$urandom(), $urandom()} & ~64'h1;
    k          = 0;
    while (k < SLOTS) begin
      kind = all_alu ? 9 : $urandom_range(0, 9);
      side = 1'($urandom_range(0, 1));
      if (kind == 0 && k < SLOTS - 1) begin
        g.uop[k]   = make_uop(FU_STA, 1'b1, side);
        g.uop[k+1] = make_uop(FU_STD, 1'b0, side);

        // SC or AMO, often with rd equal to rs2
        if ($urandom_range(0, 1) == 0) begin
          g.uop[k].dst       = pick_reg(1'b0);
          g.uop[k].dst_valid = (g.uop[k].dst.idx != 0);
          if ($urandom_range(0, 1) == 0) begin
            g.uop[k+1].src2_valid = 1'b1;
            g.uop[k+1].src2       = g.uop[k].dst;
          end
        end
        k += 2;
      end else if (kind == 1 && !g.br.valid) begin
        g.uop[k]       = make_uop(FU_BR, 1'b1, side);
        g.br.valid     = 1'b1;
        g.br.slot      = SLOT_W'(k);
        g.br.pred_taken = 1'($urandom_range(0, 1));
        k += 1;
      end else if (kind == 2) begin
        g.uop[k] = make_uop(FU_LD, 1'b1, side);
        k += 1;
      end else if (kind == 3) begin
        g.uop[k] = make_uop(FU_FMA, 1'b1, side);
        k += 1;
      end else if (kind == 4) begin
        g.uop[k] = make_uop(FU_NONE, 1'b1, side);
        k += 1;
      end else begin
        g.uop[k] = make_uop(FU_ALU, 1'b1, side);
        k += 1;
      end
      if (!all_alu && $urandom_range(0, 3) == 0) break;
    end
    return g;
  endfunction

  function automatic int count_dst(disp_group_t g, bit is_fp);
    int n;
    n = 0;
    for (int k = 0; k < SLOTS; k++) begin
      if (g.uop[k].valid && g.uop[k].dst_valid && g.uop[k].dst.is_fp == is_fp &&
          (is_fp || g.uop[k].dst.idx != 0)) n++;
    end
    return n;
  endfunction

  function automatic int free_bq(bit side);
    int choice [$];
    for (int i = 0; i < BQ_DEPTH; i++) if (!bq_used[side][i]) choice.push_back(i);
    if (choice.size() == 0) return -1;
    return choice[$urandom_range(0, choice.size() - 1)];
  endfunction

  // ==========================================================================
  // CHECKS
  // ==========================================================================
  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic check_rename(bit killed);
    if (!expect_valid || killed) begin
      if (map_rename.valid) fail("map_rename valid without a surviving dispatch");
      return;
    end
    if (!map_rename.valid) begin
      fail("map_rename not valid after a dispatch");
      return;
    end
    if (map_rename.gct != expect_ren.gct) fail("group tag");
    if (map_rename.start_pc != expect_ren.start_pc) fail("start pc");
    for (int k = 0; k < SLOTS; k++) begin
      if (!expect_ren.uop[k].uop.valid) continue;
      if (map_rename.uop[k].uop != expect_ren.uop[k].uop) fail($sformatf("slot %0d micro-op", k));
      if (map_rename.uop[k].gct != expect_ren.gct) fail($sformatf("slot %0d tag", k));
      if (map_rename.uop[k].slot != SLOT_W'(k)) fail($sformatf("slot %0d number", k));
      if (expect_ren.uop[k].uop.src1_valid && map_rename.uop[k].psrc1 != PREG_W'(expect_psrc[k][0]))
        fail($sformatf("slot %0d psrc1 %0d expected %0d", k, map_rename.uop[k].psrc1,
                       expect_psrc[k][0]));
      if (expect_ren.uop[k].uop.src2_valid && map_rename.uop[k].psrc2 != PREG_W'(expect_psrc[k][1]))
        fail($sformatf("slot %0d psrc2 %0d expected %0d", k, map_rename.uop[k].psrc2,
                       expect_psrc[k][1]));
      if (expect_ren.uop[k].uop.src3_valid && map_rename.uop[k].psrc3 != PREG_W'(expect_psrc[k][2]))
        fail($sformatf("slot %0d psrc3 %0d expected %0d", k, map_rename.uop[k].psrc3,
                       expect_psrc[k][2]));
      if (map_rename.uop[k].pdst != expect_ren.uop[k].pdst)
        fail($sformatf("slot %0d pdst %0d expected %0d", k, map_rename.uop[k].pdst,
                       expect_ren.uop[k].pdst));
      if (expect_ren.uop[k].uop.fu == FU_LD && map_rename.uop[k].lq_id != expect_ren.uop[k].lq_id)
        fail($sformatf("slot %0d lq_id", k));
      if (expect_ren.uop[k].uop.fu inside {FU_STA, FU_STD} &&
          map_rename.uop[k].sq_id != expect_ren.uop[k].sq_id)
        fail($sformatf("slot %0d sq_id", k));
      if (expect_ren.br.valid && expect_ren.br.slot == SLOT_W'(k) &&
          map_rename.uop[k].bq_id != expect_ren.uop[k].bq_id)
        fail($sformatf("slot %0d bq_id", k));
    end
  endtask

  task automatic check_counts();
    int mi;
    int mf;
    mi = model.free_int.size();
    mf = model.free_fp.size();
    // The count is conservative in the cycle after a mispredict
    if (redirect_last) begin
      if (int'(free_int) > mi) fail($sformatf("free int %0d above model %0d", free_int, mi));
      if (int'(free_fp) > mf) fail($sformatf("free fp %0d above model %0d", free_fp, mf));
    end else begin
      if (int'(free_int) != mi) fail($sformatf("free int %0d, model %0d", free_int, mi));
      if (int'(free_fp) != mf) fail($sformatf("free fp %0d, model %0d", free_fp, mf));
    end
    if (!model.owners_ok()) fail("model lost register ownership");
  endtask

  // ==========================================================================
  // ONE CYCLE OF TRAFFIC
  // ==========================================================================
  task automatic drive_idle();
    gct_flush    = '0;
    fxu_redirect = '0;
    idu_dispatch = '0;
    gct_complete = '0;
  endtask

  function automatic complete_t completion(map_group m);
    complete_t c;
    c         = '0;
    c.valid   = 1'b1;
    c.gct     = m.tag;
    c.start_pc = m.grp.start_pc;
    for (int k = 0; k < SLOTS; k++) begin
      c.slot[k].live      = m.live[k];
      c.slot[k].first     = m.grp.uop[k].first;
      c.slot[k].dst_valid = m.grp.uop[k].dst_valid;
      c.slot[k].dst       = m.grp.uop[k].dst;
      c.slot[k].pdst      = PREG_W'(m.pdst[k]);
    end
    return c;
  endfunction

  task automatic release_bq(map_group m);
    if (m.grp.br.valid) bq_used[m.bq.side][m.bq.idx] = 1'b0;
  endtask

  task automatic step();
    bit          do_flush;
    bit          do_redirect;
    bit          do_complete;
    int          pos;
    int          eligible [$];
    map_group    oldest;
    map_group    m;
    disp_group_t g;
    bit          side;
    int          bq_index;
    int          loads;
    int          stores;
    int          psrc [3][3];

    drive_idle();
    gct_map_tail = tail_tag;
    lq_tail      = lsq_id_t'($urandom());
    sq_tail      = lsq_id_t'($urandom());
    for (int s = 0; s < ISU_SIDES; s++) begin
      bq_index   = free_bq(1'(s));
      bq_tail[s] = BQ_IDX_W'(bq_index < 0 ? 0 : bq_index);
    end

    // Completion of the oldest group, at least two cycles after dispatch
    do_complete = 1'b0;
    if (model.inflight.size() > 0 && model.inflight[0].born <= cycle - 2 &&
        $urandom_range(0, 99) < complete_pct) begin
      do_complete = 1'b1;
    end

    // Flush or mispredict; a branch must be renamed before it can resolve
    do_flush    = ($urandom_range(0, 999) < flush_pct);
    do_redirect = 1'b0;
    pos         = -1;
    if (!do_flush && $urandom_range(0, 999) < redirect_pct) begin
      for (int i = (do_complete ? 1 : 0); i < model.inflight.size(); i++) begin
        if (model.inflight[i].grp.br.valid && !model.inflight[i].resolved &&
            model.inflight[i].born <= cycle - 2) eligible.push_back(i);
      end
      if (eligible.size() > 0) begin
        do_redirect = 1'b1;
        pos = eligible[$urandom_range(0, eligible.size() - 1)];
      end
    end

    if (do_complete) begin
      gct_complete = completion(model.inflight[0]);
    end
    if (do_flush) begin
      gct_flush.valid = 1'b1;
      gct_flush.kind  = FLUSH_REFETCH;
    end
    if (do_redirect) begin
      m = model.inflight[pos];
      fxu_redirect.valid = 1'b1;
      fxu_redirect.gct   = m.tag;
      fxu_redirect.slot  = m.grp.br.slot;
      fxu_redirect.bq_id = m.bq;
    end

    // Dispatch when resources allow and no flush is under way
    g = '0;
    if (!do_flush && !do_redirect && model.inflight.size() < GCT_DEPTH &&
        $urandom_range(0, 99) < 75) begin
      g = make_group(dense);
      if (count_dst(g, 1'b0) > int'(free_int)) begin
        g = '0;
        n_int_full++;
      end
      if (count_dst(g, 1'b1) > int'(free_fp)) g = '0;
      if (g.br.valid) begin
        side = g.uop[g.br.slot].side;
        if (bq_used[side] == 6'b111111) g = '0;
      end
    end
    idu_dispatch = g;

    #1;
    check_rename(do_flush || do_redirect);
    check_counts();

    // Model, in the order the hardware sees the events
    if (do_complete) begin
      oldest = model.complete();
      release_bq(oldest);
      n_complete++;
    end
    if (do_flush) begin
      foreach (model.inflight[i]) release_bq(model.inflight[i]);
      model.flush();
      tail_tag = do_complete ? gct_next(oldest.tag) :
                 (model.inflight.size() > 0 ? model.inflight[0].tag : tail_tag);
      n_flush++;
      if (do_complete) n_complete_with_flush++;
    end
    if (do_redirect) begin
      if (pos > 0 && do_complete) pos = pos - 1;
      for (int i = pos + 1; i < model.inflight.size(); i++) release_bq(model.inflight[i]);
      tail_tag = gct_next(model.inflight[pos].tag);
      model.mispredict(pos);
      n_redirect++;
      if (redirect_last) n_back_to_back_redirect++;
      if (do_complete) n_complete_with_redirect++;
    end

    expect_valid = 1'b0;
    if (g.valid) begin
      bq_id_t bq;
      bq = '0;
      if (g.br.valid) begin
        bq.side = g.uop[g.br.slot].side;
        bq.idx  = bq_tail[bq.side];
        bq_used[bq.side][bq.idx] = 1'b1;
      end
      m = model.dispatch(g, tail_tag, cycle, bq, psrc);
      expect_psrc  = psrc;
      expect_valid = 1'b1;
      expect_ren   = '0;
      expect_ren.gct      = tail_tag;
      expect_ren.start_pc = g.start_pc;
      expect_ren.br       = g.br;
      loads  = 0;
      stores = 0;
      for (int k = 0; k < SLOTS; k++) begin
        expect_ren.uop[k].uop   = g.uop[k];
        expect_ren.uop[k].pdst  = PREG_W'(m.pdst[k]);
        expect_ren.uop[k].bq_id = bq;
        expect_ren.uop[k].lq_id = lq_tail + LSQ_IDX_W'(loads);
        if (g.uop[k].fu == FU_STD) expect_ren.uop[k].sq_id = sq_tail + LSQ_IDX_W'(stores - 1);
        else expect_ren.uop[k].sq_id = sq_tail + LSQ_IDX_W'(stores);
        if (g.uop[k].valid && g.uop[k].fu == FU_LD) loads++;
        if (g.uop[k].valid && g.uop[k].fu == FU_STA) stores++;
        for (int j = 0; j < k; j++) begin
          if (g.uop[j].dst_valid && g.uop[k].src1_valid && g.uop[k].src1 == g.uop[j].dst)
            n_intra_dependence++;
        end
        if (k > 0 && g.uop[k].valid && !g.uop[k].first && g.uop[k-1].dst_valid
            && g.uop[k].src2_valid && g.uop[k].src2 == g.uop[k-1].dst) begin
          n_own_destination++;
        end
      end
      tail_tag = gct_next(tail_tag);
      n_dispatch++;
      if (redirect_last) n_dispatch_after_redirect++;
    end
    redirect_last = do_redirect;
  endtask

  task automatic reset_all();
    model.reset();
    tail_tag      = '0;
    bq_used[0]    = '0;
    bq_used[1]    = '0;
    redirect_last = 1'b0;
    expect_valid  = 1'b0;
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    model  = new();
    errors = 0;
    cycle  = 0;
    n_dispatch = 0;
    n_complete = 0;
    n_redirect = 0;
    n_flush = 0;
    n_dispatch_after_redirect = 0;
    n_back_to_back_redirect = 0;
    n_complete_with_redirect = 0;
    n_complete_with_flush = 0;
    n_intra_dependence = 0;
    n_own_destination  = 0;
    n_int_full = 0;
    n_resets = 0;
    in_reset = 1'b1;
    reset_all();
    drive_idle();
    gct_map_tail = '0;
    lq_tail = '0;
    sq_tail = '0;
    bq_tail = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;

    while (cycle < CYCLES) begin
      @(negedge clk);
      cycle++;
      if (cycle % PHASE_CYCLES == 1) begin
        complete_pct = $urandom_range(0, 2) == 0 ? 15 : ($urandom_range(0, 1) ? 60 : 95);
        redirect_pct = $urandom_range(0, 1) ? 30 : 150;
        flush_pct    = $urandom_range(0, 1) ? 3 : 20;
        dense        = ($urandom_range(0, 3) == 0);
      end

      // Reset in mid-traffic, then traffic in the first cycle after it
      if (cycle == RESET_AT) begin
        drive_idle();
        rst_n = 1'b0;
        #2;
        reset_all();
        @(negedge clk);
        rst_n = 1'b1;
        n_resets++;
        cycle++;
      end
      step();
    end

    // Drain: complete everything, then the counts must be full
    @(negedge clk);
    drive_idle();
    while (model.inflight.size() > 0) begin
      gct_complete = completion(model.inflight[0]);
      #1;
      void'(model.complete());
      @(negedge clk);
      gct_complete = '0;
    end
    @(negedge clk);
    if (int'(free_int) != INT_FREE_REGS || int'(free_fp) != FP_FREE_REGS)
      fail($sformatf("after drain free counts %0d/%0d", free_int, free_fp));

    $display("dispatch %0d complete %0d mispredict %0d flush %0d", n_dispatch, n_complete,
             n_redirect, n_flush);
    $display("dispatch after mispredict %0d, back-to-back mispredicts %0d",
             n_dispatch_after_redirect, n_back_to_back_redirect);
    $display("complete with mispredict %0d, complete with flush %0d", n_complete_with_redirect,
             n_complete_with_flush);
    $display("intra-group dependences %0d, integer list short %0d, resets %0d", n_intra_dependence,
             n_int_full, n_resets);
    $display("atomics with rd equal to rs2 %0d", n_own_destination);

    // Every scenario must have been reached
    if (n_dispatch_after_redirect == 0 || n_back_to_back_redirect == 0 ||
        n_complete_with_redirect == 0 || n_complete_with_flush == 0 ||
        n_intra_dependence == 0 || n_int_full == 0 || n_resets == 0 ||
        n_own_destination == 0) begin
      fail("a required scenario was not reached");
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED (watchdog)");
    $finish;
  end

endmodule

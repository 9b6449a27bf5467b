// Formal harness of the register mapper: every physical register is free, mapped or held by exactly one group.
module enc_map_formal
  import enc_pkg::*;
(
  input logic                               clk_i,
  input disp_group_t                        idu_dispatch_i,
  input logic [ISU_SIDES-1:0][BQ_IDX_W-1:0] isu_map_bq_tail_i,
  input logic                               flush_i,
  input logic                               complete_i,        // complete the oldest group
  input logic                               redirect_i,
  input logic [2:0]                         redirect_group_i   // group that mispredicts
);

  // ==========================================================================
  // SIZES
  // ==========================================================================
  localparam int unsigned ARCH_REGS  = 2;
  localparam int unsigned INT_PREGS  = 6;
  localparam int unsigned FP_PREGS   = 4;
  localparam int unsigned SNAP_ROWS  = 4;
  localparam int unsigned SIDE_SNAPS = 2;
  localparam int unsigned GROUPS     = 4;  // groups in flight
  localparam int unsigned GROUP_W    = $clog2(GROUPS + 1);
  localparam int unsigned INT_FREE   = INT_PREGS - ARCH_REGS;
  localparam int unsigned FP_FREE    = FP_PREGS - ARCH_REGS;
  localparam int unsigned INT_PREG_W = $clog2(INT_PREGS);
  localparam int unsigned FP_PREG_W  = $clog2(FP_PREGS);
  localparam int unsigned INT_PTR_W  = $clog2(INT_FREE) + 1;
  localparam int unsigned FP_PTR_W   = $clog2(FP_FREE) + 1;
  localparam int unsigned ARCH_W     = $clog2(ARCH_REGS);

  typedef logic [INT_PREGS-2:0][INT_PREG_W-1:0] int_preg_list_t;
  typedef logic [FP_PREGS-1:0][FP_PREG_W-1:0] fp_preg_list_t;

  // ==========================================================================
  // RESET
  // ==========================================================================
  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end
  assign rst_n = started_q;

  // ==========================================================================
  // MAPPER
  // ==========================================================================
  flush_t            flush;
  redirect_t         redirect;
  complete_t         complete;
  ren_group_t        rename;
  logic [PREG_W-1:0] free_int;
  logic [PREG_W-1:0] free_fp;

  enc_map #(
    .ARCH_REGS  (ARCH_REGS),
    .INT_PREGS  (INT_PREGS),
    .FP_PREGS   (FP_PREGS),
    .SNAP_ROWS  (SNAP_ROWS),
    .SIDE_SNAPS (SIDE_SNAPS)
  ) u_dut (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .gct_flush_i        (flush),
    .fxu_redirect_i     (redirect),
    .idu_dispatch_i     (idu_dispatch_i),
    .gct_map_tail_i     ('0),
    .lsu_map_lq_tail_i  ('0),
    .lsu_map_sq_tail_i  ('0),
    .isu_map_bq_tail_i  (isu_map_bq_tail_i),
    .map_idu_free_int_o (free_int),
    .map_idu_free_fp_o  (free_fp),
    .map_rename_o       (rename),
    .gct_complete_i     (complete)
  );

  // ==========================================================================
  // GROUPS IN FLIGHT
  // ==========================================================================
  // Oldest group in entry 0. A group enters when its renamed form leaves the
  // mapper, one cycle after dispatch, and holds the registers of its live
  // destination slots until it completes or is flushed.
  typedef struct packed {
    logic [SLOTS-1:0]                  live;
    logic [SLOTS-1:0]                  dst_valid;
    logic [SLOTS-1:0]                  dst_fp;
    logic [SLOTS-1:0][ARCH_W-1:0]      dst;
    logic [SLOTS-1:0][INT_PREG_W-1:0]  pdst;
    logic                              has_branch;
    logic [SLOT_W-1:0]                 br_slot;
    bq_id_t                            bq_id;
  } group_t;

  group_t [GROUPS-1:0] group_q;
  logic [GROUP_W-1:0]  count_q   = '0;
  logic                pending_q = 1'b0;  // dispatched in the cycle before
  group_t              pending;
  group_t [GROUPS-1:0] group_d;
  logic [GROUP_W-1:0]  count_d;
  logic [GROUP_W-1:0]  keep;

  function automatic logic [$clog2(SNAP_ROWS)-1:0] snap_row(bq_id_t id);
    return id.side ? $clog2(SNAP_ROWS)'(id.idx + SIDE_SNAPS) : $clog2(SNAP_ROWS)'(id.idx);
  endfunction

  function automatic logic holds_int(group_t group, int k);
    return group.live[k] && group.dst_valid[k] && !group.dst_fp[k] && group.dst[k] != '0;
  endfunction

  function automatic logic holds_fp(group_t group, int k);
    return group.live[k] && group.dst_valid[k] && group.dst_fp[k];
  endfunction

  always_comb begin
    pending            = '0;
    pending.has_branch = rename.br.valid;
    pending.br_slot    = rename.br.slot;
    pending.bq_id      = rename.uop[rename.br.slot].bq_id;
    for (int k = 0; k < SLOTS; k++) begin
      pending.live[k]      = rename.uop[k].uop.valid;
      pending.dst_valid[k] = rename.uop[k].uop.dst_valid;
      pending.dst_fp[k]    = rename.uop[k].uop.dst.is_fp;
      pending.dst[k]       = rename.uop[k].uop.dst.idx[ARCH_W-1:0];
      pending.pdst[k]      = rename.uop[k].pdst[INT_PREG_W-1:0];
    end
  end

  // Completion, mispredict and flush as the completion table sends them
  always_comb begin
    complete       = '0;
    complete.valid = complete_i && count_q != '0;
    for (int k = 0; k < SLOTS; k++) begin
      complete.slot[k].live      = group_q[0].live[k];
      complete.slot[k].dst_valid = group_q[0].dst_valid[k];
      complete.slot[k].dst       = '{is_fp: group_q[0].dst_fp[k], idx: 5'(group_q[0].dst[k])};
      complete.slot[k].pdst      = PREG_W'(group_q[0].pdst[k]);
    end

    redirect       = '0;
    redirect.valid = redirect_i;
    redirect.slot  = group_q[redirect_group_i].br_slot;
    redirect.bq_id = group_q[redirect_group_i].bq_id;

    flush          = '0;
    flush.valid    = flush_i;
  end

  always_comb begin
    group_d = group_q;
    count_d = count_q;
    keep    = GROUP_W'(redirect_group_i);
    if (complete.valid) begin
      for (int g = 0; g < GROUPS - 1; g++) begin
        group_d[g] = group_q[g+1];
      end
      group_d[GROUPS-1] = '0;
      count_d           = count_q - 1'b1;
      keep              = GROUP_W'(redirect_group_i) - 1'b1;
    end
    if (redirect.valid) begin
      for (int k = 0; k < SLOTS; k++) begin
        if (SLOT_W'(k) > group_d[keep].br_slot) begin
          group_d[keep].live[k] = 1'b0;
        end
      end
      for (int g = 0; g < GROUPS; g++) begin
        if (GROUP_W'(g) > keep) begin
          group_d[g] = '0;
        end
      end
      count_d = keep + 1'b1;
    end
    if (rename.valid) begin
      group_d[count_d] = pending;
      count_d          = count_d + 1'b1;
    end
    if (flush.valid) begin
      group_d = '0;
      count_d = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      group_q   <= '0;
      count_q   <= '0;
      pending_q <= 1'b0;
    end else begin
      group_q   <= group_d;
      count_q   <= count_d;
      pending_q <= idu_dispatch_i.valid;
    end
  end

  // ==========================================================================
  // INPUTS
  // ==========================================================================
  // The IDU dispatches only outside flushes and mispredicts, into a free
  // completion table entry, with enough free registers as the mapper counts
  // them, and names only the registers of the reduced mapper. A branch takes
  // a snapshot row that no group in flight owns. A mispredict names a group
  // in flight that owns a branch and does not complete in that cycle.
  logic [SLOT_W-1:0] int_needed;
  logic [SLOT_W-1:0] fp_needed;
  bq_id_t            new_bq_id;
  logic              bq_id_busy;

  always_comb begin
    int_needed = '0;
    fp_needed  = '0;
    for (int k = 0; k < SLOTS; k++) begin
      if (idu_dispatch_i.uop[k].valid && idu_dispatch_i.uop[k].dst_valid) begin
        if (idu_dispatch_i.uop[k].dst.is_fp) begin
          fp_needed = fp_needed + 1'b1;
        end else if (idu_dispatch_i.uop[k].dst.idx != '0) begin
          int_needed = int_needed + 1'b1;
        end
      end
    end

    new_bq_id.side = idu_dispatch_i.uop[idu_dispatch_i.br.slot].side;
    new_bq_id.idx  = isu_map_bq_tail_i[new_bq_id.side];
    bq_id_busy     = pending_q && pending.has_branch && pending.bq_id == new_bq_id;
    for (int g = 0; g < GROUPS; g++) begin
      if (GROUP_W'(g) < count_q && group_q[g].has_branch && group_q[g].bq_id == new_bq_id) begin
        bq_id_busy = 1'b1;
      end
    end
  end

  always_comb begin
    if (!rst_n) begin
      assume (!idu_dispatch_i.valid && !flush_i && !redirect_i && !complete_i);
    end
    if (idu_dispatch_i.valid) begin
      assume (!flush_i && !redirect_i);
      assume (int'(count_q) + int'(pending_q) < GROUPS);
      assume (PREG_W'(int_needed) <= free_int && PREG_W'(fp_needed) <= free_fp);
      for (int k = 0; k < SLOTS; k++) begin
        if (idu_dispatch_i.uop[k].valid && idu_dispatch_i.uop[k].dst_valid) begin
          assume (idu_dispatch_i.uop[k].dst.idx < 5'(ARCH_REGS));
        end
      end
      if (idu_dispatch_i.br.valid) begin
        assume (idu_dispatch_i.br.slot < SLOT_W'(SLOTS));
        assume (new_bq_id.idx < BQ_IDX_W'(SIDE_SNAPS));
        assume (!bq_id_busy);
      end
    end
    if (redirect_i) begin
      assume (redirect_group_i < count_q);
      assume (group_q[redirect_group_i].has_branch);
      assume (!(complete.valid && redirect_group_i == '0));
    end
  end

  // ==========================================================================
  // OWNERSHIP
  // ==========================================================================
  // Places that own a register: the free part of the free list from the
  // head in use (the restored head in the cycle after a mispredict), the
  // architected mapper (x0 owns integer register 0), and the destination
  // slots of the groups in flight. The group in the rename register counts
  // from the cycle its registers leave the free list. Places that hold
  // different registers, all in range, and are as many as the registers
  // give every register exactly one owner.
  localparam int unsigned INT_PLACES = INT_FREE + ARCH_REGS + (GROUPS + 1) * SLOTS;
  localparam int unsigned FP_PLACES  = FP_FREE + ARCH_REGS + (GROUPS + 1) * SLOTS;

  logic [INT_PLACES-1:0]                 int_place_valid;
  logic [INT_PLACES-1:0][INT_PREG_W-1:0] int_place;
  logic [FP_PLACES-1:0]                  fp_place_valid;
  logic [FP_PLACES-1:0][INT_PREG_W-1:0]  fp_place;
  logic [INT_PTR_W-1:0]                  int_free_now;
  logic [FP_PTR_W-1:0]                   fp_free_now;
  logic                                  int_once;
  logic                                  fp_once;

  always_comb begin
    logic [INT_PTR_W-1:0] int_head;
    logic [FP_PTR_W-1:0]  fp_head;
    group_t               group;
    logic                 present;
    int                   int_n;
    int                   fp_n;

    int_head     = u_dut.u_int_free.head_now;
    fp_head      = u_dut.u_fp_free.head_now;
    int_free_now = INT_PTR_W'(INT_FREE) - (int_head - u_dut.u_int_free.arch_head_q);
    fp_free_now  = FP_PTR_W'(FP_FREE) - (fp_head - u_dut.u_fp_free.arch_head_q);

    // Free
    for (int i = 0; i < INT_FREE; i++) begin
      int_place_valid[i] = INT_PTR_W'(i) < int_free_now;
      int_place[i] = u_dut.u_int_free.entry_q[int_head[INT_PTR_W-2:0] + (INT_PTR_W-1)'(i)];
    end
    for (int i = 0; i < FP_FREE; i++) begin
      fp_place_valid[i] = FP_PTR_W'(i) < fp_free_now;
      fp_place[i] = INT_PREG_W'(u_dut.u_fp_free.entry_q[fp_head[FP_PTR_W-2:0]
                                                       + (FP_PTR_W-1)'(i)]);
    end

    // Mapped
    for (int r = 0; r < ARCH_REGS; r++) begin
      int_place_valid[INT_FREE+r] = 1'b1;
      int_place[INT_FREE+r]       = u_dut.int_arch_q[r];
      fp_place_valid[FP_FREE+r]   = 1'b1;
      fp_place[FP_FREE+r]         = INT_PREG_W'(u_dut.fp_arch_q[r]);
    end

    // Held
    int_n = INT_FREE + ARCH_REGS;
    fp_n  = FP_FREE + ARCH_REGS;
    for (int g = 0; g <= GROUPS; g++) begin
      group   = (g < GROUPS) ? group_q[g] : pending;
      present = (g < GROUPS) ? GROUP_W'(g) < count_q : pending_q;
      for (int k = 0; k < SLOTS; k++) begin
        int_place_valid[int_n] = present && holds_int(group, k);
        int_place[int_n]       = group.pdst[k];
        fp_place_valid[fp_n]   = present && holds_fp(group, k);
        fp_place[fp_n]         = group.pdst[k];
        int_n++;
        fp_n++;
      end
    end

    int_once = 1'b1;
    for (int i = 0; i < INT_PLACES; i++) begin
      if (int_place_valid[i] && int'(int_place[i]) >= INT_PREGS) int_once = 1'b0;
      for (int j = i + 1; j < INT_PLACES; j++) begin
        if (int_place_valid[i] && int_place_valid[j] && int_place[i] == int_place[j]) begin
          int_once = 1'b0;
        end
      end
    end
    if ($countones(int_place_valid) != INT_PREGS) int_once = 1'b0;

    fp_once = 1'b1;
    for (int i = 0; i < FP_PLACES; i++) begin
      if (fp_place_valid[i] && int'(fp_place[i]) >= FP_PREGS) fp_once = 1'b0;
      for (int j = i + 1; j < FP_PLACES; j++) begin
        if (fp_place_valid[i] && fp_place_valid[j] && fp_place[i] == fp_place[j]) begin
          fp_once = 1'b0;
        end
      end
    end
    if ($countones(fp_place_valid) != FP_PREGS) fp_once = 1'b0;
  end

  // ==========================================================================
  // INDUCTION INVARIANTS
  // ==========================================================================
  // The held part of each free list, from the architected head to the head
  // in use, lists the destinations of the groups in flight in order, and the
  // snapshot of a branch group holds the heads just after its branch slot.
  localparam int unsigned SNAP_W  = INT_PTR_W + FP_PTR_W + (ARCH_REGS - 1) * INT_PREG_W
                                    + ARCH_REGS * FP_PREG_W;
  localparam int unsigned HELD_W  = 4;

  logic [HELD_W-1:0] int_held;
  logic [HELD_W-1:0] fp_held;
  logic              int_order_ok;
  logic              fp_order_ok;
  logic              snap_ok;
  logic              bq_ok;

  always_comb begin
    group_t                  group;
    logic                    present;
    logic [INT_PTR_W-1:0]    int_arch_head;
    logic [FP_PTR_W-1:0]     fp_arch_head;
    logic [SNAP_W-1:0]       snap;
    logic [INT_PTR_W-1:0]    snap_int_head;
    logic [FP_PTR_W-1:0]     snap_fp_head;

    int_arch_head = u_dut.u_int_free.arch_head_q;
    fp_arch_head  = u_dut.u_fp_free.arch_head_q;
    int_held      = '0;
    fp_held       = '0;
    int_order_ok  = 1'b1;
    fp_order_ok   = 1'b1;
    snap_ok       = 1'b1;
    bq_ok         = 1'b1;
    for (int g = 0; g <= GROUPS; g++) begin
      group   = (g < GROUPS) ? group_q[g] : pending;
      present = (g < GROUPS) ? GROUP_W'(g) < count_q : pending_q;
      snap    = u_dut.u_snapshots.g_flops.mem_q[snap_row(group.bq_id)];
      snap_int_head = snap[SNAP_W-1-:INT_PTR_W];
      snap_fp_head  = snap[SNAP_W-1-INT_PTR_W-:FP_PTR_W];
      if (present && group.has_branch
          && (group.bq_id.idx >= BQ_IDX_W'(SIDE_SNAPS) || group.br_slot >= SLOT_W'(SLOTS))) begin
        bq_ok = 1'b0;
      end
      for (int k = 0; k < SLOTS; k++) begin
        if (present && holds_int(group, k)) begin
          if (int_held < HELD_W'(INT_FREE)
              && u_dut.u_int_free.entry_q[int_arch_head[INT_PTR_W-2:0] + (INT_PTR_W-1)'(int_held)]
                 != group.pdst[k]) begin
            int_order_ok = 1'b0;
          end
          int_held = int_held + 1'b1;
        end
        if (present && holds_fp(group, k)) begin
          if (fp_held < HELD_W'(FP_FREE)
              && INT_PREG_W'(u_dut.u_fp_free.entry_q[fp_arch_head[FP_PTR_W-2:0]
                                                     + (FP_PTR_W-1)'(fp_held)])
                 != group.pdst[k]) begin
            fp_order_ok = 1'b0;
          end
          fp_held = fp_held + 1'b1;
        end
        if (present && group.has_branch && group.br_slot == SLOT_W'(k)) begin
          if (snap_int_head != int_arch_head + INT_PTR_W'(int_held)
              || snap_fp_head != fp_arch_head + FP_PTR_W'(fp_held)) begin
            snap_ok = 1'b0;
          end
        end
      end
    end
  end

  // Registers of the free list and the architected mapper are all different
  logic int_distinct;
  logic fp_distinct;

  always_comb begin
    int_preg_list_t int_list;
    fp_preg_list_t  fp_list;
    for (int i = 0; i < INT_FREE; i++) int_list[i] = u_dut.u_int_free.entry_q[i];
    for (int r = 1; r < ARCH_REGS; r++) int_list[INT_FREE+r-1] = u_dut.int_arch_q[r];
    for (int i = 0; i < FP_FREE; i++) fp_list[i] = u_dut.u_fp_free.entry_q[i];
    for (int r = 0; r < ARCH_REGS; r++) fp_list[FP_FREE+r] = u_dut.fp_arch_q[r];
    int_distinct = u_dut.int_arch_q[0] == '0;
    fp_distinct  = 1'b1;
    for (int i = 0; i < INT_PREGS - 1; i++) begin
      if (int_list[i] == '0 || int'(int_list[i]) >= INT_PREGS) int_distinct = 1'b0;
      for (int j = i + 1; j < INT_PREGS - 1; j++) begin
        if (int_list[i] == int_list[j]) int_distinct = 1'b0;
      end
    end
    for (int i = 0; i < FP_PREGS; i++) begin
      if (int'(fp_list[i]) >= FP_PREGS) fp_distinct = 1'b0;
      for (int j = i + 1; j < FP_PREGS; j++) begin
        if (fp_list[i] == fp_list[j]) fp_distinct = 1'b0;
      end
    end
  end

  // ==========================================================================
  // CHECKS
  // ==========================================================================
  // The owners task assumes the invariants that the invariants task proves,
  // and proves ownership from them in a single step.
`ifdef MAP_OWNERS
`define MAP_INVARIANT assume
`else
`define MAP_INVARIANT assert
`endif

  always_comb begin
    if (rst_n) begin
`ifdef MAP_OWNERS
      assert (int_once);
      assert (fp_once);
`endif

      // The free counts never promise a register that is not free
      `MAP_INVARIANT (free_int <= PREG_W'(int_free_now));
      `MAP_INVARIANT (free_fp <= PREG_W'(fp_free_now));

      // Induction
      `MAP_INVARIANT (int_distinct && fp_distinct);
      `MAP_INVARIANT (int_order_ok && fp_order_ok);
      `MAP_INVARIANT (int_held <= HELD_W'(INT_FREE) && fp_held <= HELD_W'(FP_FREE));
      `MAP_INVARIANT (HELD_W'(INT_PTR_W'(u_dut.u_int_free.head_now - u_dut.u_int_free.arch_head_q))
                      == int_held);
      `MAP_INVARIANT (HELD_W'(FP_PTR_W'(u_dut.u_fp_free.head_now - u_dut.u_fp_free.arch_head_q))
                      == fp_held);
      `MAP_INVARIANT (u_dut.u_int_free.free_q == INT_PTR_W'(INT_FREE)
                      - (u_dut.u_int_free.head_q - u_dut.u_int_free.arch_head_q));
      `MAP_INVARIANT (u_dut.u_fp_free.free_q == FP_PTR_W'(FP_FREE)
                      - (u_dut.u_fp_free.head_q - u_dut.u_fp_free.arch_head_q));
      `MAP_INVARIANT (snap_ok && bq_ok);
      `MAP_INVARIANT (int'(count_q) + int'(pending_q) <= GROUPS);
      `MAP_INVARIANT (pending_q == u_dut.rename_valid_q);
      for (int k = 0; k < SLOTS; k++) begin
        `MAP_INVARIANT (!pending_q || (rename.uop[k].pdst >> INT_PREG_W) == '0);
      end
      `MAP_INVARIANT (INT_PTR_W'(u_dut.u_int_free.head_q - u_dut.u_int_free.arch_head_q)
                      >= INT_PTR_W'(u_dut.u_int_free.head_now - u_dut.u_int_free.arch_head_q));
      `MAP_INVARIANT (FP_PTR_W'(u_dut.u_fp_free.head_q - u_dut.u_fp_free.arch_head_q)
                      >= FP_PTR_W'(u_dut.u_fp_free.head_now - u_dut.u_fp_free.arch_head_q));
    end
  end

  // ==========================================================================
  // COVER
  // ==========================================================================
  // A full wrap of the integer list pointers, a mispredict and a flush that
  // return held registers, and a group that takes three registers
  logic int_wrapped_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      int_wrapped_q <= 1'b0;
    end else if (u_dut.u_int_free.arch_head_q[INT_PTR_W-1]) begin
      int_wrapped_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (int_wrapped_q && !u_dut.u_int_free.arch_head_q[INT_PTR_W-1]);
      cover (u_dut.restore_q && u_dut.u_int_free.head_now != u_dut.u_int_free.head_q);
      cover (flush_i && int_held != '0 && fp_held != '0);
      cover (idu_dispatch_i.valid && int_needed == SLOT_W'(SLOTS));
    end
  end

endmodule

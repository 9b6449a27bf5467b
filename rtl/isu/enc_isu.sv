// Issue unit: two issue sides, wakeup and select, load shadows and branch queues.
module enc_isu
  import enc_pkg::*;
  import enc_isu_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  // Shared interface structs: only some of their fields are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input  flush_t                               gct_flush_i,
  input  redirect_t                            fxu_redirect_i,
  input  gct_tag_t                             gct_head_i,
  input  complete_t                            gct_complete_i,
  input  disp_group_t                          idu_dispatch_i,
  input  ren_group_t                           map_rename_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [ISU_SIDES-1:0][ISU_CNT_W-1:0]  isu_idu_free_o,
  output logic [ISU_SIDES-1:0][BQ_IDX_W-1:0]   isu_idu_bq_free_o,
  output logic [ISU_SIDES-1:0][BQ_IDX_W-1:0]   isu_map_bq_tail_o,
  output issue_t [NUM_FX_PIPES-1:0]            isu_fx_issue_o,
  output issue_t [NUM_LS_PIPES-1:0]            isu_ls_issue_o,
  output issue_t                               isu_fp_issue_o,
  output logic [NUM_FX_PIPES-1:0]              isu_fx_kill_o,
  output logic [NUM_LS_PIPES-1:0]              isu_ls_kill_o,
  output logic                                 isu_fp_kill_o,
  input  wakeup_t                              fxu_isu_wakeup_i,
  input  wakeup_t                              fpu_isu_wakeup_i,
  input  recycle_t [NUM_LS_PIPES-1:0]          lsu_isu_recycle_i,
  input  logic [NUM_LS_PIPES-1:0]              lsu_isu_reject_i,
  input  bq_resolve_t [NUM_FX_PIPES-1:0]       fxu_isu_resolve_i,
  output bp_train_t                            isu_bpu_train_o
);

  // The functions below look at a few fields of a wide struct
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic enters_queue(uop_t uop);
    return uop.valid && (uop.fu != FU_NONE) && !uop.exc.valid;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // LOAD SHADOWS
  // ==========================================================================
  // Shadow id of a load is its pipe and the phase of its issue cycle. Its
  // reject arrives LAT_LOAD + 1 cycles later, so that phase is the one
  // confirmed or rejected now.
  localparam logic RESET_PHASE = 1'((LAT_LOAD + 1) % PHASES);

  function automatic shadow_t phase_ids(logic phase);
    shadow_t ids;
    ids = '0;
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      ids[p*PHASES+int'(phase)] = 1'b1;
    end
    return ids;
  endfunction

  logic    phase_q;
  shadow_t confirm_mask;      // ids decided this cycle, a flop of its own for fanout
  shadow_t reject_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q      <= 1'b0;
      confirm_mask <= phase_ids(RESET_PHASE);
    end else begin
      phase_q      <= !phase_q;
      confirm_mask <= phase_ids(!(phase_q ^ RESET_PHASE));
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      for (int h = 0; h < PHASES; h++) begin
        reject_mask[p*PHASES+h] = confirm_mask[p*PHASES+h] && lsu_isu_reject_i[p];
      end
    end
  end

  // ==========================================================================
  // G2 RESERVATION
  // ==========================================================================
  logic [ISU_SIDES-1:0][ISU_CNT_W-1:0] pending;
  logic [ISU_SIDES-1:0]                bq_alloc;
  logic                                branch_side_g2;

  // A group's branch sits in slots 0 to 2, so slot 3 never occurs
  assign branch_side_g2 = (idu_dispatch_i.br.slot == 2'd2) ? idu_dispatch_i.uop[2].side :
                          (idu_dispatch_i.br.slot == 2'd1) ? idu_dispatch_i.uop[1].side :
                                                             idu_dispatch_i.uop[0].side;

  always_comb begin
    pending = '0;
    for (int s = 0; s < ISU_SIDES; s++) begin
      for (int k = 0; k < SLOTS; k++) begin
        if (idu_dispatch_i.valid && enters_queue(
                idu_dispatch_i.uop[k]
            ) && (idu_dispatch_i.uop[k].side == 1'(s))) begin
          pending[s] = pending[s] + 1'b1;
        end
      end
      bq_alloc[s] = idu_dispatch_i.valid && idu_dispatch_i.br.valid && (branch_side_g2 == 1'(s));
    end
  end

  // ==========================================================================
  // D3 ENTRY WRITE
  // ==========================================================================
  // The third source only ever names an FP register (FMA addend), so the
  // integer table has two read ports a slot
  localparam int unsigned READS = SLOTS * NUM_SRC;
  localparam int unsigned INT_SRC = 2;
  localparam int unsigned INT_READS = SLOTS * INT_SRC;

  logic    [SLOTS-1:0]              d3_enter;
  preg_t   [READS-1:0]              read_preg;
  preg_t   [INT_READS-1:0]          int_read_preg;
  logic    [INT_READS-1:0]          int_ready;
  shadow_t [INT_READS-1:0]          int_shadow;
  logic    [READS-1:0]              fp_ready;
  shadow_t [READS-1:0]              fp_shadow;
  logic    [SLOTS-1:0]              int_clear;
  logic    [SLOTS-1:0]              fp_clear;
  preg_t   [SLOTS-1:0]              clear_preg;
  logic    [SLOTS-1:0][NUM_SRC-1:0] alloc_ready;
  shadow_t [SLOTS-1:0][NUM_SRC-1:0] alloc_shadow;
  logic    [ISU_SIDES-1:0][SLOTS-1:0] alloc_valid;
  ren_uop_t [SLOTS-1:0]             d3_rop;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      ren_uop_t rop;
      rop       = map_rename_i.uop[k];
      d3_rop[k] = rop;
      d3_enter[k] = map_rename_i.valid && enters_queue(rop.uop);
      for (int s = 0; s < ISU_SIDES; s++) begin
        alloc_valid[s][k] = d3_enter[k] && (rop.uop.side == 1'(s));
      end
      read_preg[k * NUM_SRC + 0] = rop.psrc1;
      read_preg[k * NUM_SRC + 1] = rop.psrc2;
      read_preg[k * NUM_SRC + 2] = rop.psrc3;
      int_read_preg[k * INT_SRC + 0] = rop.psrc1;
      int_read_preg[k * INT_SRC + 1] = rop.psrc2;
      clear_preg[k] = rop.pdst;
      int_clear[k]  = map_rename_i.valid && rop.uop.valid && rop.uop.dst_valid && !rop.uop.dst.is_fp;
      fp_clear[k]   = map_rename_i.valid && rop.uop.valid && rop.uop.dst_valid && rop.uop.dst.is_fp;
    end
  end

  // Source state at write: table, then x0 and absent sources, then older
  // slots of the same group
  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      logic  [NUM_SRC-1:0] src_valid;
      lreg_t [NUM_SRC-1:0] src_lreg;
      src_valid[0] = d3_rop[k].uop.src1_valid;
      src_valid[1] = d3_rop[k].uop.src2_valid;
      src_valid[2] = d3_rop[k].uop.src3_valid;
      src_lreg[0]  = d3_rop[k].uop.src1;
      src_lreg[1]  = d3_rop[k].uop.src2;
      src_lreg[2]  = d3_rop[k].uop.src3;
      for (int s = 0; s < NUM_SRC; s++) begin
        int unsigned r;
        r = k * NUM_SRC + s;
        alloc_ready[k][s]  = fp_ready[r];
        alloc_shadow[k][s] = fp_shadow[r];
        if ((s < INT_SRC) && !src_lreg[s].is_fp) begin
          alloc_ready[k][s]  = int_ready[k * INT_SRC + s];
          alloc_shadow[k][s] = int_shadow[k * INT_SRC + s];
        end
        if (src_is_ready(src_valid[s], src_lreg[s], read_preg[r])) begin
          alloc_ready[k][s]  = 1'b1;
          alloc_shadow[k][s] = '0;
        end else begin
          for (int j = 0; j < k; j++) begin
            if (d3_rop[j].uop.valid && d3_rop[j].uop.dst_valid &&
                (d3_rop[j].uop.dst.is_fp == src_lreg[s].is_fp) &&
                (d3_rop[j].pdst == read_preg[r])) begin
              alloc_ready[k][s]  = 1'b0;
              alloc_shadow[k][s] = '0;
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // READY TABLES
  // ==========================================================================
  wake_bus_t [NUM_BUSES-1:0] wake;

  enc_isu_ready #(
    .NUM_REGS (NUM_PREG_INT),
    .IS_FP    (1'b0),
    .READS    (INT_READS)
  ) u_ready_int (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .flush_i       (gct_flush_i.valid),
    .wake_i        (wake),
    .reject_i      (reject_mask),
    .confirm_i     (confirm_mask),
    .clear_valid_i (int_clear),
    .clear_preg_i  (clear_preg),
    .read_preg_i   (int_read_preg),
    .read_ready_o  (int_ready),
    .read_shadow_o (int_shadow)
  );

  enc_isu_ready #(
    .NUM_REGS (NUM_PREG_FP),
    .IS_FP    (1'b1),
    .READS    (READS)
  ) u_ready_fp (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .flush_i       (gct_flush_i.valid),
    .wake_i        (wake),
    .reject_i      (reject_mask),
    .confirm_i     (confirm_mask),
    .clear_valid_i (fp_clear),
    .clear_preg_i  (clear_preg),
    .read_preg_i   (read_preg),
    .read_ready_o  (fp_ready),
    .read_shadow_o (fp_shadow)
  );

  // ==========================================================================
  // ISSUE SIDES
  // ==========================================================================
  logic [ISU_SIDES-1:0][NUM_WAKE_CLASSES-1:0] fx_block_next;
  logic [NUM_WAKE_CLASSES-1:0]                fp_block_next;
  logic [ISU_SIDES-1:0]                       fp_take;
  select_t [ISU_SIDES-1:0]                    fx_select;
  select_t [ISU_SIDES-1:0]                    ls_select;
  select_t [ISU_SIDES-1:0]                    fp_candidate;
  wake_bus_t [ISU_SIDES-1:0][1:0]             fx_wake;
  logic [ISU_SIDES-1:0][ISU_CNT_W-1:0]        used_early;
  logic [ISU_SIDES-1:0][NUM_PORT_CLASSES-1:0] select_free;

  for (genvar s = 0; s < ISU_SIDES; s++) begin : g_side
    enc_isu_side u_side (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (gct_flush_i.valid),
      .redirect_i     (fxu_redirect_i),
      .gct_head_i     (gct_head_i),
      .alloc_valid_i  (alloc_valid[s]),
      .alloc_rop_i    (d3_rop),
      .alloc_ready_i  (alloc_ready),
      .alloc_shadow_i (alloc_shadow),
      .wake_i         (wake),
      .reject_i       (reject_mask),
      .confirm_i      (confirm_mask),
      .reject_pipe_i  (lsu_isu_reject_i),
      .fx_block_next_i (fx_block_next[s]),
      .fp_block_next_i (fp_block_next),
      .ls_block_i     (lsu_isu_recycle_i[s].valid),
      .fp_take_i      (fp_take[s]),
      .fx_select_o    (fx_select[s]),
      .ls_select_o    (ls_select[s]),
      .fp_select_o    (fp_candidate[s]),
      .fx_wake_o      (fx_wake[s]),
      .used_early_o   (used_early[s]),
      .select_free_o  (select_free[s])
    );
  end

  // ==========================================================================
  // FP PORT
  // ==========================================================================
  select_t fp_select;

  always_comb begin
    fp_take = '0;
    if (fp_candidate[0].valid && fp_candidate[1].valid) begin
      if (younger_than(
              fp_candidate[1].tag.gct,
              fp_candidate[1].tag.slot,
              fp_candidate[0].tag.gct,
              fp_candidate[0].tag.slot
          )) begin
        fp_take[0] = 1'b1;
      end else begin
        fp_take[1] = 1'b1;
      end
    end else begin
      fp_take[0] = fp_candidate[0].valid;
      fp_take[1] = fp_candidate[1].valid;
    end
    fp_select = fp_take[1] ? fp_candidate[1] : fp_candidate[0];
    fp_select.live = fp_select.live && (fp_take[0] || fp_take[1]);
  end

  // ==========================================================================
  // WAKEUP
  // ==========================================================================
  logic     [NUM_FX_PIPES-1:0] fx_valid_q;
  logic     [NUM_LS_PIPES-1:0] ls_valid_q;
  logic                        fp_valid_q;
  isu_tag_t [NUM_FX_PIPES-1:0] fx_tag_q;
  isu_tag_t [NUM_LS_PIPES-1:0] ls_tag_q;
  isu_tag_t                    fp_tag_q;
  shadow_t [NUM_FX_PIPES-1:0] fx_shadow_q;
  shadow_t [NUM_LS_PIPES-1:0] ls_shadow_q;
  shadow_t                    fp_shadow_q;
  wake_e                      fx0_wake_q;
  wake_e                      fp_wake_q;

  enc_isu_wake u_wake (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .flush_i       (gct_flush_i.valid),
    .redirect_i    (fxu_redirect_i),
    .phase_i       (phase_q),
    .reject_i      (reject_mask),
    .confirm_i     (confirm_mask),
    .fx_select_i   (fx_select),
    .ls_select_i   (ls_select),
    .fp_select_i   (fp_select),
    .fx_wake_i     (fx_wake),
    .recycle_i     (lsu_isu_recycle_i),
    .div_wakeup_i  (fxu_isu_wakeup_i),
    .fdiv_wakeup_i (fpu_isu_wakeup_i),
    .div_killed_i  (isu_fx_kill_o[0] && (fx0_wake_q == WAKE_DIV)),
    .fdiv_killed_i (isu_fp_kill_o && (fp_wake_q == WAKE_FDIV)),
    .wake_o        (wake),
    .fx_block_next_o (fx_block_next),
    .fp_block_next_o (fp_block_next)
  );

  // ==========================================================================
  // ISSUE REGISTERS
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fx_valid_q  <= '0;
      ls_valid_q  <= '0;
      fp_valid_q  <= 1'b0;
      fx_shadow_q <= '0;
      ls_shadow_q <= '0;
      fp_shadow_q <= '0;
      fx0_wake_q  <= WAKE_NONE;
      fp_wake_q   <= WAKE_NONE;
    end else begin
      for (int f = 0; f < NUM_FX_PIPES; f++) begin
        fx_valid_q[f]  <= fx_select[f].live && !gct_flush_i.valid;
        fx_shadow_q[f] <= fx_select[f].shadow;
      end
      for (int p = 0; p < NUM_LS_PIPES; p++) begin
        ls_valid_q[p]  <= ls_select[p].live && !gct_flush_i.valid;
        ls_shadow_q[p] <= ls_select[p].shadow;
      end
      fp_valid_q  <= fp_select.live && !gct_flush_i.valid;
      fp_shadow_q <= fp_select.shadow;
      fx0_wake_q  <= fx_select[0].wake;
      fp_wake_q   <= fp_select.wake;
    end
  end

  // Tags follow the payload read and need no reset
  always_ff @(posedge clk_i) begin
    for (int f = 0; f < NUM_FX_PIPES; f++) begin
      fx_tag_q[f] <= fx_select[f].tag;
    end
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      ls_tag_q[p] <= ls_select[p].tag;
    end
    fp_tag_q <= fp_select.tag;
  end

  // ==========================================================================
  // PAYLOAD ARRAYS
  // ==========================================================================
  // Every port has its own copy, written together at rename and read with
  // the picked entry's group in the select cycle
  localparam int unsigned PORTS = NUM_FX_PIPES + NUM_LS_PIPES + 1;
  localparam int unsigned PORT_FP_INDEX = NUM_FX_PIPES + NUM_LS_PIPES;

  // The rows are written for every group renamed in D3, even one that a
  // flush or mispredict removes in that cycle. Such a group is younger than
  // everything left, so its row is dead, and the enable comes from a flop of
  // its own instead of loading the rename valid net with 35 macro pins.
  logic payload_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      payload_write_q <= 1'b0;
    end else begin
      payload_write_q <= idu_dispatch_i.valid && !gct_flush_i.valid && !fxu_redirect_i.valid;
    end
  end

  isu_payload_t [SLOTS-1:0]              write_payload;
  logic         [PORTS-1:0]              read_valid;
  logic         [PORTS-1:0][GCT_IDX_W-1:0] read_index;
  logic         [PORTS-1:0][SLOT_W-1:0]  read_slot_rf;
  isu_payload_t [PORTS-1:0]              payload_rf;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      write_payload[k] = payload_of(map_rename_i.uop[k]);
    end
    for (int f = 0; f < NUM_FX_PIPES; f++) begin
      read_valid[f]   = fx_select[f].valid;
      read_index[f]   = fx_select[f].tag.gct.idx;
      read_slot_rf[f] = fx_tag_q[f].slot;
    end
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      read_valid[NUM_FX_PIPES + p]   = ls_select[p].valid;
      read_index[NUM_FX_PIPES + p]   = ls_select[p].tag.gct.idx;
      read_slot_rf[NUM_FX_PIPES + p] = ls_tag_q[p].slot;
    end
    read_valid[PORT_FP_INDEX]   = fp_select.valid;
    read_index[PORT_FP_INDEX]   = fp_select.tag.gct.idx;
    read_slot_rf[PORT_FP_INDEX] = fp_tag_q.slot;
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_payload
    enc_isu_payload u_payload (
      .clk_i           (clk_i),
      .write_valid_i   (payload_write_q),
      .write_index_i   (map_rename_i.gct.idx),
      .write_payload_i (write_payload),
      .read_valid_i    (read_valid[port]),
      .read_index_i    (read_index[port]),
      .read_slot_rf_i  (read_slot_rf[port]),
      .payload_rf_o    (payload_rf[port])
    );
  end

  issue_t [NUM_FX_PIPES-1:0] fx_issue;

  always_comb begin
    for (int f = 0; f < NUM_FX_PIPES; f++) begin
      fx_issue[f]       = '0;
      fx_issue[f].valid = fx_valid_q[f];
      fx_issue[f].rop   = rop_of(fx_tag_q[f], payload_rf[f]);
    end
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      isu_ls_issue_o[p]       = '0;
      isu_ls_issue_o[p].valid = ls_valid_q[p];
      isu_ls_issue_o[p].rop   = rop_of(ls_tag_q[p], payload_rf[NUM_FX_PIPES + p]);
      isu_ls_kill_o[p]        = ls_valid_q[p] && (|(ls_shadow_q[p] & reject_mask));
    end
    isu_fp_issue_o       = '0;
    isu_fp_issue_o.valid = fp_valid_q;
    isu_fp_issue_o.rop   = rop_of(fp_tag_q, payload_rf[PORT_FP_INDEX]);
    isu_fp_kill_o        = fp_valid_q && (|(fp_shadow_q & reject_mask));
    for (int f = 0; f < NUM_FX_PIPES; f++) begin
      isu_fx_kill_o[f] = fx_valid_q[f] && (|(fx_shadow_q[f] & reject_mask));
    end
  end

  // ==========================================================================
  // BRANCH QUEUES
  // ==========================================================================
  logic                  branch_side_d3;
  /* verilator lint_off UNUSEDSIGNAL */
  ren_uop_t              branch_rop_d3;     // side, offset and bq_id only
  /* verilator lint_on UNUSEDSIGNAL */
  bp_train_t [ISU_SIDES-1:0] train;

  assign branch_rop_d3  = (map_rename_i.br.slot == 2'd2) ? map_rename_i.uop[2] :
                          (map_rename_i.br.slot == 2'd1) ? map_rename_i.uop[1] :
                                                           map_rename_i.uop[0];
  assign branch_side_d3 = branch_rop_d3.uop.side;

  // Branch PC: a four-bit add, then the upper bits or their increment. The
  // increment uses a prefix AND, because a plain add of the 64-bit start
  // PC was built as a ripple carry that missed the clock.
  localparam int unsigned PC_LOW_W = 4;
  localparam int unsigned PC_UP_W = VADDR_W - PC_LOW_W;

  logic   [PC_LOW_W:0]   branch_pc_low;
  logic   [PC_UP_W-1:0]  branch_pc_up;
  logic   [PC_UP_W-1:0]  branch_pc_ones;   // bit i: upper bits i down to 0 all set
  logic   [PC_UP_W-1:0]  branch_pc_inc;
  vaddr_t                branch_pc;

  always_comb begin
    branch_pc_low  = {1'b0, map_rename_i.start_pc[PC_LOW_W-1:0]} + {1'b0, branch_rop_d3.uop.pc_offset};
    branch_pc_up   = map_rename_i.start_pc[VADDR_W-1:PC_LOW_W];
    branch_pc_ones = branch_pc_up;
    for (int d = 1; d < PC_UP_W; d = d * 2) begin
      for (int i = PC_UP_W - 1; i >= d; i--) begin
        branch_pc_ones[i] = branch_pc_ones[i] & branch_pc_ones[i-d];
      end
    end
    branch_pc_inc[0] = !branch_pc_up[0];
    for (int i = 1; i < PC_UP_W; i++) begin
      branch_pc_inc[i] = branch_pc_up[i] ^ branch_pc_ones[i-1];
    end
    branch_pc = {
      branch_pc_low[PC_LOW_W] ? branch_pc_inc : branch_pc_up, branch_pc_low[PC_LOW_W-1:0]
    };
  end

  for (genvar s = 0; s < ISU_SIDES; s++) begin : g_bq
    bq_resolve_t [NUM_FX_PIPES-1:0] resolve;

    always_comb begin
      for (int f = 0; f < NUM_FX_PIPES; f++) begin
        resolve[f]       = fxu_isu_resolve_i[f];
        resolve[f].valid = fxu_isu_resolve_i[f].valid && (fxu_isu_resolve_i[f].bq_id.side == 1'(s));
      end
    end

    enc_isu_bq u_bq (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .flush_i             (gct_flush_i.valid),
      .redirect_i          (fxu_redirect_i),
      .alloc_i             (bq_alloc[s]),
      .write_i             (map_rename_i.valid && map_rename_i.br.valid && (branch_side_d3 == 1'(s))),
      .write_index_i       (branch_rop_d3.bq_id.idx),
      .write_gct_i         (map_rename_i.gct),
      .write_slot_i        (map_rename_i.br.slot),
      .write_branch_i      (map_rename_i.br),
      .write_pc_i          (branch_pc),
      .resolve_i           (resolve),
      .release_i           (gct_complete_i.valid && gct_complete_i.has_branch &&
                            (gct_complete_i.bq_id.side == 1'(s))),
      .release_index_i     (gct_complete_i.bq_id.idx),
      .train_o             (train[s]),
      .tail_o              (isu_map_bq_tail_o[s]),
      .free_o              (isu_idu_bq_free_o[s])
    );
  end

  // ==========================================================================
  // BRANCH PREDICTION ARRAYS
  // ==========================================================================
  // The prediction of a group's branch is written with its payload row and
  // read like it: by FX0 and FX1 at select, and by the training at
  // completion. It is wide enough for register-file macros, which the
  // branch-queue flops it replaces were not.
  localparam int unsigned BRANCH_READS = NUM_FX_PIPES + 1;
  localparam int unsigned TRAIN_READ = NUM_FX_PIPES;
  localparam int unsigned GCT_ROWS = 2 ** GCT_IDX_W;

  logic        [BRANCH_READS-1:0]                branch_read_valid;
  logic        [BRANCH_READS-1:0][GCT_IDX_W-1:0] branch_read_index;
  isu_branch_t [BRANCH_READS-1:0]                branch_rf;
  isu_branch_t                                   branch_write;
  logic                                          train_read;

  assign train_read = gct_complete_i.valid && gct_complete_i.has_branch;

  always_comb begin
    branch_write.pred_taken  = map_rename_i.br.pred_taken;
    branch_write.pred_target = map_rename_i.br.pred_target;
    branch_write.meta        = map_rename_i.br.meta;
    for (int f = 0; f < NUM_FX_PIPES; f++) begin
      branch_read_valid[f] = fx_select[f].valid;
      branch_read_index[f] = fx_select[f].tag.gct.idx;
    end
    branch_read_valid[TRAIN_READ] = train_read;
    branch_read_index[TRAIN_READ] = gct_complete_i.gct.idx;
  end

  for (genvar r = 0; r < BRANCH_READS; r++) begin : g_branch
    enc_ram_1r1w #(
      .DEPTH (GCT_ROWS),
      .WIDTH ($bits(isu_branch_t))
    ) u_ram (
      .clk_i   (clk_i),
      .re_i    (branch_read_valid[r]),
      .raddr_i (branch_read_index[r]),
      .rdata_o (branch_rf[r]),
      .we_i    (payload_write_q),
      .waddr_i (map_rename_i.gct.idx),
      .wdata_i (branch_write)
    );
  end

  always_comb begin
    for (int f = 0; f < NUM_FX_PIPES; f++) begin
      isu_fx_issue_o[f] = fx_issue[f];
      if ((fx_issue[f].rop.uop.fu == FU_BR) && (fx_issue[f].rop.uop.op != op_t'(BR_JAL))) begin
        isu_fx_issue_o[f].pred_taken  = branch_rf[f].pred_taken;
        isu_fx_issue_o[f].pred_target = branch_rf[f].pred_target;
        isu_fx_issue_o[f].meta        = branch_rf[f].meta;
      end
    end
  end

  // ==========================================================================
  // TRAINING
  // ==========================================================================
  bp_train_t train_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_q <= '0;
    end else begin
      train_q <= train[gct_complete_i.bq_id.side];
    end
  end

  always_comb begin
    isu_bpu_train_o      = train_q;
    isu_bpu_train_o.meta = train_q.valid ? branch_rf[TRAIN_READ].meta : '0;
  end

  // ==========================================================================
  // FREE ENTRIES
  // ==========================================================================
  // Entries released by this cycle's picks are added last
  logic [ISU_SIDES-1:0][ISU_CNT_W-1:0] free_early;
  logic [ISU_SIDES-1:0][1:0]           released;
  logic [ISU_SIDES-1:0][ISU_CNT_W-1:0] free_next;

  always_comb begin
    for (int s = 0; s < ISU_SIDES; s++) begin
      free_early[s] = ISU_CNT_W'(ISU_DEPTH) - used_early[s] - pending[s];
      released[s]   = 2'(select_free[s][PORT_FX]) + 2'(select_free[s][PORT_LS]) +
                      2'(select_free[s][PORT_FP]);
      free_next[s]  = free_early[s] + ISU_CNT_W'(released[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      isu_idu_free_o <= '{default: ISU_CNT_W'(ISU_DEPTH)};
    end else begin
      isu_idu_free_o <= free_next;
    end
  end

endmodule

// Register renaming: unified and architected mappers, free lists and snapshots.
module enc_map
  import enc_pkg::*;
#(
  parameter int unsigned ARCH_REGS  = enc_map_pkg::ARCH_REGS,
  parameter int unsigned INT_PREGS  = NUM_PREG_INT,
  parameter int unsigned FP_PREGS   = NUM_PREG_FP,
  parameter int unsigned SNAP_ROWS  = enc_map_pkg::SNAP_ROWS,
  parameter int unsigned SIDE_SNAPS = BQ_DEPTH,                  // rows of side 0, side 1 above
  localparam int unsigned INT_FREE   = INT_PREGS - ARCH_REGS,    // x0 holds preg 0
  localparam int unsigned FP_FREE    = FP_PREGS - ARCH_REGS,
  localparam int unsigned INT_PREG_W = $clog2(INT_PREGS),
  localparam int unsigned FP_PREG_W  = $clog2(FP_PREGS),
  localparam int unsigned INT_PTR_W  = $clog2(INT_FREE) + 1,
  localparam int unsigned FP_PTR_W   = $clog2(FP_FREE) + 1,
  localparam int unsigned SNAP_IDX_W = $clog2(SNAP_ROWS)
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,

  // FLUSHES
  // Only the valid bits and the snapshot index are needed here
  /* verilator lint_off UNUSEDSIGNAL */
  input  flush_t                             gct_flush_i,
  input  redirect_t                          fxu_redirect_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // DISPATCH
  input  disp_group_t                        idu_dispatch_i,
  input  gct_tag_t                           gct_map_tail_i,
  input  lsq_id_t                            lsu_map_lq_tail_i,
  input  lsq_id_t                            lsu_map_sq_tail_i,
  input  logic [ISU_SIDES-1:0][BQ_IDX_W-1:0] isu_map_bq_tail_i,
  output logic [PREG_W-1:0]                  map_idu_free_int_o,
  output logic [PREG_W-1:0]                  map_idu_free_fp_o,
  output ren_group_t                         map_rename_o,

  // COMPLETION
  // Group-level fields serve the LSU, ISU and commit monitor
  /* verilator lint_off UNUSEDSIGNAL */
  input  complete_t                          gct_complete_i
  /* verilator lint_on UNUSEDSIGNAL */
);

  // ==========================================================================
  // SNAPSHOT FORMAT
  // ==========================================================================
  typedef logic [INT_PREG_W-1:0] int_preg_t;
  typedef logic [FP_PREG_W-1:0] fp_preg_t;

  typedef struct packed {
    logic [INT_PTR_W-1:0]       int_head;
    logic [FP_PTR_W-1:0]        fp_head;
    int_preg_t [ARCH_REGS-1:1]  int_map;
    fp_preg_t [ARCH_REGS-1:0]   fp_map;
  } snapshot_t;

  localparam int unsigned SNAP_W = $bits(snapshot_t);

  function automatic logic [SNAP_IDX_W-1:0] snap_index(bq_id_t id);
    return id.side ? SNAP_IDX_W'(id.idx) + SNAP_IDX_W'(SIDE_SNAPS) : SNAP_IDX_W'(id.idx);
  endfunction

  // ==========================================================================
  // DECLARATIONS
  // ==========================================================================
  // Unified and architected mappers; entry x0 stays zero and is never written
  int_preg_t [ARCH_REGS-1:0]        int_map_q;
  fp_preg_t [ARCH_REGS-1:0]         fp_map_q;
  int_preg_t [ARCH_REGS-1:0]        int_arch_q;
  fp_preg_t [ARCH_REGS-1:0]         fp_arch_q;

  int_preg_t [ARCH_REGS-1:0]        int_map_d;
  fp_preg_t [ARCH_REGS-1:0]         fp_map_d;
  int_preg_t [ARCH_REGS-1:0]        int_arch_d;
  fp_preg_t [ARCH_REGS-1:0]         fp_arch_d;

  // Snapshot restore
  logic                             restore_q;
  snapshot_t                        snap_rdata;
  snapshot_t                        snap_wdata;
  logic                             snap_we;
  logic [SNAP_IDX_W-1:0]            snap_waddr;

  // Rename
  logic                             flush;
  logic                             redirect;
  logic                             dispatch;
  logic                             restore;
  logic [SLOTS-1:0]                 int_alloc;
  logic [SLOTS-1:0]                 fp_alloc;
  logic [SLOT_W-1:0]                int_pops;
  logic [SLOT_W-1:0]                fp_pops;
  int_preg_t [SLOTS-1:0]            int_pop_preg;
  fp_preg_t [SLOTS-1:0]             fp_pop_preg;
  logic [INT_PTR_W-1:0]             int_head;
  logic [FP_PTR_W-1:0]              fp_head;
  preg_t [SLOTS-1:0]                pdst;
  ren_group_t                       rename_d;
  ren_group_t                       rename_q;
  logic                             rename_valid_q;

  // Completion
  logic [SLOT_W-1:0]                int_pushes;
  logic [SLOT_W-1:0]                fp_pushes;
  int_preg_t [SLOTS-1:0]            int_push_preg;
  fp_preg_t [SLOTS-1:0]             fp_push_preg;
  logic [INT_PTR_W-1:0]             int_free;
  logic [FP_PTR_W-1:0]              fp_free;

  // ==========================================================================
  // CONTROL
  // ==========================================================================
  assign flush    = gct_flush_i.valid;
  assign redirect = fxu_redirect_i.valid;
  // The IDU never dispatches in a flush or mispredict cycle. Renaming is not
  // gated here to keep the flush off the rename path; a flush overrides
  // the head pointers and the mapper in that cycle anyway.
  assign dispatch = idu_dispatch_i.valid;

  // A snapshot read in the redirect cycle is used directly in the next one,
  // so a group dispatched then already renames against the restored state.
  // A flush in that cycle still wins, through the register updates.
  assign restore  = restore_q;

  // ==========================================================================
  // SNAPSHOTS
  // ==========================================================================
  // Only twelve rows are used in the core, six a side. The depth is padded
  // to that of the register-file macros, so the array leaves the
  // standard-cell area.
  enc_ram_1r1w #(
    .DEPTH (SNAP_ROWS),
    .WIDTH (SNAP_W)
  ) u_snapshots (
    .clk_i   (clk_i),
    .re_i    (redirect),
    .raddr_i (snap_index(fxu_redirect_i.bq_id)),
    .rdata_o (snap_rdata),
    .we_i    (snap_we),
    .waddr_i (snap_waddr),
    .wdata_i (snap_wdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_q <= 1'b0;
    end else begin
      restore_q <= redirect & ~flush;
    end
  end

  // ==========================================================================
  // FREE LISTS
  // ==========================================================================
  enc_map_freelist #(
    .CAPACITY   (INT_FREE),
    .PREG_BITS  (INT_PREG_W),
    .FIRST_FREE (ARCH_REGS)
  ) u_int_free (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .restore_i      (restore),
    .restore_head_i (snap_rdata.int_head),
    .flush_i        (flush),
    .pop_count_i    (int_pops),
    .head_o         (int_head),
    .pop_preg_o     (int_pop_preg),
    .push_count_i   (int_pushes),
    .push_preg_i    (int_push_preg),
    .free_count_o   (int_free)
  );

  enc_map_freelist #(
    .CAPACITY   (FP_FREE),
    .PREG_BITS  (FP_PREG_W),
    .FIRST_FREE (ARCH_REGS)
  ) u_fp_free (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .restore_i      (restore),
    .restore_head_i (snap_rdata.fp_head),
    .flush_i        (flush),
    .pop_count_i    (fp_pops),
    .head_o         (fp_head),
    .pop_preg_o     (fp_pop_preg),
    .push_count_i   (fp_pushes),
    .push_preg_i    (fp_push_preg),
    .free_count_o   (fp_free)
  );

  assign map_idu_free_int_o = PREG_W'(int_free);
  assign map_idu_free_fp_o  = PREG_W'(fp_free);

  // ==========================================================================
  // RENAME
  // ==========================================================================
  always_comb begin
    int_preg_t [ARCH_REGS-1:0]        int_walk;
    fp_preg_t [ARCH_REGS-1:0]         fp_walk;
    logic [SLOT_W-1:0]                int_count;
    logic [SLOT_W-1:0]                fp_count;
    logic [LSQ_IDX_W:0]               loads;
    logic [LSQ_IDX_W:0]               stores;
    logic                             br_side;
    int_preg_t [ARCH_REGS-1:0]        int_inst_walk;
    fp_preg_t [ARCH_REGS-1:0]         fp_inst_walk;
    uop_t                             uop;
    lreg_t                            src;
    preg_t                            psrc;

    int_walk  = restore ? {snap_rdata.int_map, INT_PREG_W'(0)} : int_map_q;
    fp_walk   = restore ? snap_rdata.fp_map : fp_map_q;
    int_inst_walk = int_walk;
    fp_inst_walk  = fp_walk;
    int_count = '0;
    fp_count  = '0;
    loads     = '0;
    stores    = '0;
    br_side   = 1'b0;
    for (int k = 0; k < SLOTS; k++) begin
      if (idu_dispatch_i.br.slot == SLOT_W'(k)) begin
        br_side = idu_dispatch_i.uop[k].side;
      end
    end

    snap_we    = dispatch & idu_dispatch_i.br.valid;
    snap_waddr = snap_index('{side: br_side, idx: isu_map_bq_tail_i[br_side]});
    snap_wdata = '0;

    rename_d            = '0;
    rename_d.valid      = dispatch;
    rename_d.gct        = gct_map_tail_i;
    rename_d.start_pc   = idu_dispatch_i.start_pc;
    rename_d.length     = idu_dispatch_i.length;
    rename_d.ends_taken = idu_dispatch_i.ends_taken;
    rename_d.serial     = idu_dispatch_i.serial;
    rename_d.br         = idu_dispatch_i.br;

    for (int k = 0; k < SLOTS; k++) begin
      uop = idu_dispatch_i.uop[k];

      // Destination
      int_alloc[k] = dispatch & uop.valid & uop.dst_valid & ~uop.dst.is_fp & (uop.dst.idx != '0);
      fp_alloc[k]  = dispatch & uop.valid & uop.dst_valid & uop.dst.is_fp;
      pdst[k]      = '0;
      if (int_alloc[k]) begin
        pdst[k] = PREG_W'(int_pop_preg[int_count]);
      end else if (fp_alloc[k]) begin
        pdst[k] = PREG_W'(fp_pop_preg[fp_count]);
      end

      // Sources see the destinations of earlier instructions only. The STD
      // of an SC or AMO whose rd is its rs2 must read the old rs2, because
      // the new one is written by the head op that waits for this data.
      if (uop.first) begin
        int_inst_walk = int_walk;
        fp_inst_walk  = fp_walk;
      end
      for (int s = 0; s < 3; s++) begin
        src  = (s == 0) ? uop.src1 : (s == 1) ? uop.src2 : uop.src3;
        psrc = '0;
        if (src.is_fp) begin
          psrc = PREG_W'(fp_inst_walk[src.idx]);
        end else begin
          psrc = PREG_W'(int_inst_walk[src.idx]);
        end
        case (s)
          0:       rename_d.uop[k].psrc1 = uop.src1_valid ? psrc : '0;
          1:       rename_d.uop[k].psrc2 = uop.src2_valid ? psrc : '0;
          default: rename_d.uop[k].psrc3 = uop.src3_valid ? psrc : '0;
        endcase
      end

      // Identifiers; an STD shares the SQ entry of its own instruction's STA
      rename_d.uop[k].uop   = uop;
      rename_d.uop[k].gct   = gct_map_tail_i;
      rename_d.uop[k].slot  = SLOT_W'(k);
      rename_d.uop[k].pdst  = pdst[k];
      rename_d.uop[k].lq_id = lsu_map_lq_tail_i + loads;
      rename_d.uop[k].sq_id = lsu_map_sq_tail_i + stores;
      rename_d.uop[k].bq_id = '{side: br_side, idx: isu_map_bq_tail_i[br_side]};
      if (uop.fu == FU_STD && !uop.first && k > 0) begin
        if (idu_dispatch_i.uop[k-1].fu == FU_STA) begin
          rename_d.uop[k].sq_id = lsu_map_sq_tail_i + stores - 1'b1;
        end else if (k > 1 && !idu_dispatch_i.uop[k-1].first
                     && idu_dispatch_i.uop[k-2].fu == FU_STA) begin
          rename_d.uop[k].sq_id = lsu_map_sq_tail_i + stores - 1'b1;
        end
      end

      // Walk
      if (int_alloc[k]) begin
        int_walk[uop.dst.idx] = pdst[k][INT_PREG_W-1:0];
        int_count = int_count + 1'b1;
      end
      if (fp_alloc[k]) begin
        fp_walk[uop.dst.idx] = pdst[k][FP_PREG_W-1:0];
        fp_count = fp_count + 1'b1;
      end
      if (dispatch && uop.valid && uop.fu == FU_LD) begin
        loads = loads + 1'b1;
      end
      if (dispatch && uop.valid && uop.fu == FU_STA) begin
        stores = stores + 1'b1;
      end

      // Snapshot after the branch slot
      if (idu_dispatch_i.br.slot == SLOT_W'(k)) begin
        snap_wdata.int_map  = int_walk[ARCH_REGS-1:1];
        snap_wdata.fp_map   = fp_walk;
        snap_wdata.int_head = int_head + INT_PTR_W'(int_count);
        snap_wdata.fp_head  = fp_head + FP_PTR_W'(fp_count);
      end
    end

    int_pops  = int_count;
    fp_pops   = fp_count;
    int_map_d = int_walk;
    fp_map_d  = fp_walk;
  end

  // ==========================================================================
  // COMPLETION
  // ==========================================================================
  always_comb begin
    // PC offset, length and memory flags of a slot are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    complete_slot_t slot;
    /* verilator lint_on UNUSEDSIGNAL */

    int_arch_d    = int_arch_q;
    fp_arch_d     = fp_arch_q;
    int_pushes    = '0;
    fp_pushes     = '0;
    int_push_preg = '0;
    fp_push_preg  = '0;

    // Slot order, so a later slot frees the register of an earlier one
    for (int k = 0; k < SLOTS; k++) begin
      slot = gct_complete_i.slot[k];
      if (gct_complete_i.valid && slot.live && slot.dst_valid) begin
        if (slot.dst.is_fp) begin
          fp_push_preg[fp_pushes] = fp_arch_d[slot.dst.idx];
          fp_arch_d[slot.dst.idx] = slot.pdst[FP_PREG_W-1:0];
          fp_pushes = fp_pushes + 1'b1;
        end else if (slot.dst.idx != '0) begin
          int_push_preg[int_pushes] = int_arch_d[slot.dst.idx];
          int_arch_d[slot.dst.idx]  = slot.pdst[INT_PREG_W-1:0];
          int_pushes = int_pushes + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // MAPPER REGISTERS
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < ARCH_REGS; r++) begin
        int_map_q[r]  <= INT_PREG_W'(r);
        int_arch_q[r] <= INT_PREG_W'(r);
      end
      for (int r = 0; r < ARCH_REGS; r++) begin
        fp_map_q[r]  <= FP_PREG_W'(r);
        fp_arch_q[r] <= FP_PREG_W'(r);
      end
    end else begin
      int_arch_q <= int_arch_d;
      fp_arch_q  <= fp_arch_d;
      if (flush) begin
        int_map_q <= int_arch_d;
        fp_map_q  <= fp_arch_d;
      end else begin
        int_map_q <= int_map_d;
        fp_map_q  <= fp_map_d;
      end
    end
  end

  // ==========================================================================
  // RENAMED GROUP
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rename_valid_q <= 1'b0;
    end else begin
      rename_valid_q <= rename_d.valid & ~flush & ~redirect;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rename_d.valid) begin
      rename_q <= rename_d;
    end
  end

  // A flush or mispredict in D3 removes the group renamed in the cycle before
  always_comb begin
    map_rename_o       = rename_q;
    map_rename_o.valid = rename_valid_q & ~flush & ~redirect;
  end

endmodule

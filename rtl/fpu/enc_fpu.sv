// Floating-point unit: FP register file, store data, short pipe, FMA and divider.
module enc_fpu
  import enc_pkg::*;
  import enc_fpu_pkg::*;
(
  input  logic                          clk_i,
  // verilator lint_off SYNCASYNCNET
  // The bound checker samples the reset in its disable condition
  input  logic                          rst_ni,
  // verilator lint_on SYNCASYNCNET
  // verilator lint_off UNUSEDSIGNAL
  // Only some fields of the broadcasts and of the issued op are needed
  input  csr_state_t                    gct_csr_i,
  input  flush_t                        gct_flush_i,
  input  redirect_t                     fxu_redirect_i,
  input  issue_t                        isu_fp_issue_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                          isu_fp_kill_i,
  input  xlen_t                         fxu_fpu_operand_i,
  input  wb_t        [NUM_LS_PIPES-1:0] lsu_wb_i,
  output wb_t                           fpu_fxu_wb_o,
  output std_t                          fpu_lsu_std_o,
  output wakeup_t                       fpu_isu_wakeup_o,
  output finish_t                       fpu_gct_finish_o
);

  localparam int unsigned NUM_FP_WR = NUM_LS_PIPES + 1;
  localparam int unsigned NUM_FP_RD = 3;
  localparam int unsigned FP_PREG_W = $clog2(NUM_PREG_FP);
  localparam int unsigned RD_A = 0;
  localparam int unsigned RD_B = 1;
  localparam int unsigned RD_C = 2;
  localparam int unsigned DOUBLE_MISC = 0;  // three copies for the short pipe
  localparam int unsigned DOUBLE_CVT = 3;
  localparam int unsigned DOUBLE_FMA = 4;
  localparam int unsigned DOUBLE_DIV = 5;
  localparam int unsigned DOUBLE_TO_INT = 6;  // three copies for FP to integer
  localparam int unsigned DOUBLE_FMA_SIG = 9;  // nine copies for the FMA significands
  localparam int unsigned NUM_DOUBLE = 18;

  typedef struct packed {
    logic              valid;
    logic              write_fp;
    logic              write_int;
    preg_t             pdst;
    xlen_t             data;
    gct_tag_t          gct;
    logic [SLOT_W-1:0] slot;
    exc_t              exc;
    xlen_t             tval;
    logic [4:0]        fflags;
    int_round_t        int_round;
    fp_round_t         fp_round;
  } fpu_result_t;

  // ==========================================================================
  // STATE
  // ==========================================================================
  xlen_t prf_q[NUM_PREG_FP];
  logic flush_last_q;
  redirect_t redirect_last_q;  // the ISU may still issue in the cycle it sees a redirect
  // Copies of a register are kept, because synthesis joins equal registers
  (* keep *) fpu_result_t wb_q;  // holds copies of the rounding shifts

  // ==========================================================================
  // REGISTER FILE WRITE PORTS
  // ==========================================================================
  logic [NUM_FP_WR-1:0] write_valid;
  preg_t [NUM_FP_WR-1:0] write_preg;
  xlen_t [NUM_FP_WR-1:0] write_data;
  logic wb_live;
  xlen_t wb_data;
  logic [4:0] wb_fflags;

  assign wb_live = wb_q.valid && !(gct_flush_i.valid || op_younger(
      wb_q.gct, wb_q.slot, fxu_redirect_i
  ));

  always_comb begin
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      write_valid[p] = lsu_wb_i[p].valid && lsu_wb_i[p].is_fp;
      write_preg[p]  = lsu_wb_i[p].preg;
      write_data[p]  = lsu_wb_i[p].data;
    end
    write_valid[NUM_LS_PIPES] = wb_live && wb_q.write_fp;
    write_preg[NUM_LS_PIPES]  = wb_q.pdst;
    write_data[NUM_LS_PIPES]  = wb_data;
  end

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < NUM_FP_WR; w++) begin
      if (write_valid[w]) begin
        prf_q[write_preg[w][FP_PREG_W-1:0]] <= write_data[w];
      end
    end
  end

  // ==========================================================================
  // RF STAGE: READ AND BYPASS SELECT
  // ==========================================================================
  // The bypass select is done in RF, so E1 starts from registered operands.
  // The rounded write data of this unit arrives last, and as the highest
  // priority write it passes only the final mux level.
  ren_uop_t                                   rf_rop;
  logic        [NUM_FP_RD-1:0]                read_enable;
  preg_t       [NUM_FP_RD-1:0]                read_preg;
  xlen_t       [NUM_FP_RD-1:0]                read_raw;
  logic        [NUM_FP_RD-1:0][NUM_FP_WR-1:0] read_hit;
  xlen_t       [NUM_FP_RD-1:0]                read_operand;
  logic                                       rf_live;
  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker only
  logic                                       rf_uses_rm;
  // verilator lint_on UNUSEDSIGNAL
  round_mode_e                                rf_rm;

  assign rf_rop = isu_fp_issue_i.rop;

  assign read_enable[RD_A] = rf_rop.uop.src1_valid && rf_rop.uop.src1.is_fp;
  assign read_preg[RD_A] = rf_rop.psrc1;
  assign read_enable[RD_B] = rf_rop.uop.src2_valid && rf_rop.uop.src2.is_fp;
  assign read_preg[RD_B] = rf_rop.psrc2;
  assign read_enable[RD_C] = rf_rop.uop.src3_valid && rf_rop.uop.src3.is_fp;
  assign read_preg[RD_C] = rf_rop.psrc3;

  always_comb begin
    for (int r = 0; r < NUM_FP_RD; r++) begin
      read_raw[r] = read_enable[r] ? prf_q[read_preg[r][FP_PREG_W-1:0]] : '0;
      for (int w = 0; w < NUM_FP_WR; w++) begin
        read_hit[r][w] = read_enable[r] && write_valid[w] && (write_preg[w] == read_preg[r]);
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_FP_RD; r++) begin
      read_operand[r] = read_raw[r];
      for (int w = 0; w < NUM_FP_WR; w++) begin
        if (read_hit[r][w]) begin
          read_operand[r] = write_data[w];
        end
      end
    end
  end

  assign rf_live = isu_fp_issue_i.valid && !isu_fp_kill_i && !flush_last_q
                && !gct_flush_i.valid
                && !op_younger(
      rf_rop.gct, rf_rop.slot, fxu_redirect_i
  ) && !op_younger(
      rf_rop.gct, rf_rop.slot, redirect_last_q
  );

  // Dynamic rounding reads frm here. The IDU traps a reserved frm at decode,
  // so no op that rounds arrives with one.
  always_comb begin
    rf_uses_rm = (rf_rop.uop.fu == FU_FMA) || (rf_rop.uop.fu == FU_FDIV)
              || ((rf_rop.uop.fu == FU_FMISC) && (fp_op_e'(rf_rop.uop.op) inside {
                 FP_FCVT_F_F, FP_FCVT_W_F, FP_FCVT_WU_F, FP_FCVT_L_F, FP_FCVT_LU_F,
                 FP_FCVT_F_W, FP_FCVT_F_WU, FP_FCVT_F_L, FP_FCVT_F_LU}));
    rf_rm = round_mode_e'((rf_rop.uop.rm == RM_DYN) ? gct_csr_i.frm : rf_rop.uop.rm);
  end

  // ==========================================================================
  // E1 STAGE
  // ==========================================================================
  logic ex_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  // The branch and load-queue identifiers of the renamed op are not needed
  ren_uop_t ex_rop_q;
  // verilator lint_on UNUSEDSIGNAL
  xlen_t [NUM_FP_RD-1:0] ex_operand_q;
  round_mode_e ex_rm_q;
  (* keep *) logic [NUM_DOUBLE-1:0] ex_double_q;  // copies of the format bit
  fma_op_t ex_fma_op_q;
  (* keep *) logic [4:0] ex_sig_add_only_q;  // copies of add_only for the FMA significands

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_valid_q <= 1'b0;
    end else begin
      ex_valid_q <= rf_live;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rf_live) begin
      ex_rop_q          <= rf_rop;
      ex_operand_q      <= read_operand;
      ex_rm_q           <= rf_rm;
      ex_double_q       <= {NUM_DOUBLE{rf_rop.uop.size == SIZE_D}};
      ex_fma_op_q       <= fma_op_of(fp_op_e'(rf_rop.uop.op));
      ex_sig_add_only_q <= {5{fma_op_of(fp_op_e'(rf_rop.uop.op)).add_only}};
    end
  end

  logic   ex_live;
  fp_op_e ex_op;

  assign ex_live = ex_valid_q && !(gct_flush_i.valid || op_younger(
      ex_rop_q.gct, ex_rop_q.slot, fxu_redirect_i
  ));
  assign ex_op = fp_op_e'(ex_rop_q.uop.op);

  // Short pipe
  xlen_t             misc_result;
  logic        [4:0] misc_fflags;
  logic              misc_supported;
  xlen_t             cvt_result;
  logic        [4:0] cvt_fflags;
  logic              cvt_supported;
  int_round_t        cvt_int_round;
  fp_round_t         cvt_fp_round;
  fpu_result_t       ex_result;

  enc_fpu_misc u_misc (
    .op_i         (ex_op),
    .double_i     (ex_double_q[DOUBLE_MISC+:3]),
    .src_a_i      (ex_operand_q[RD_A]),
    .src_b_i      (ex_operand_q[RD_B]),
    .int_operand_i(fxu_fpu_operand_i),
    .result_o     (misc_result),
    .fflags_o     (misc_fflags),
    .supported_o  (misc_supported)
  );

  enc_fpu_cvt u_cvt (
    .op_i           (ex_op),
    .double_i       (ex_double_q[DOUBLE_CVT]),
    .to_int_double_i(ex_double_q[DOUBLE_TO_INT+:3]),
    .rm_i           (ex_rm_q),
    .src_i          (ex_operand_q[RD_A]),
    .int_operand_i  (fxu_fpu_operand_i),
    .result_o       (cvt_result),
    .fflags_o       (cvt_fflags),
    .supported_o    (cvt_supported),
    .int_round_o    (cvt_int_round),
    .fp_round_o     (cvt_fp_round)
  );

  always_comb begin
    ex_result           = '0;
    ex_result.pdst      = ex_rop_q.pdst;
    ex_result.gct       = ex_rop_q.gct;
    ex_result.slot      = ex_rop_q.slot;

    fpu_lsu_std_o       = '0;
    fpu_lsu_std_o.sq_id = ex_rop_q.sq_id;
    fpu_lsu_std_o.data  = ex_operand_q[RD_B];

    if ((ex_rop_q.uop.fu != FU_FMA) && (ex_rop_q.uop.fu != FU_FDIV)) begin
      ex_result.valid = ex_live;
    end

    if (ex_rop_q.uop.exc.valid) begin
      ex_result.exc  = ex_rop_q.uop.exc;
      ex_result.tval = xlen_t'(ex_rop_q.uop.imm);
    end else if (ex_rop_q.uop.fu == FU_STD) begin
      fpu_lsu_std_o.valid = ex_live;
    end else if ((ex_rop_q.uop.fu == FU_FMISC) && (misc_supported || cvt_supported)) begin
      ex_result.write_fp  = ex_rop_q.uop.dst_valid && ex_rop_q.uop.dst.is_fp;
      ex_result.write_int = ex_rop_q.uop.dst_valid && !ex_rop_q.uop.dst.is_fp;
      ex_result.data      = cvt_supported ? cvt_result : misc_result;
      ex_result.fflags    = cvt_supported ? cvt_fflags : misc_fflags;
      ex_result.int_round = cvt_int_round;
      ex_result.fp_round  = cvt_fp_round;
    end else begin
      ex_result.exc.valid = 1'b1;
      ex_result.exc.cause = EXC_ILLEGAL;
    end
  end

  // ==========================================================================
  // FMA PIPE
  // ==========================================================================
  typedef struct packed {
    logic     valid;
    fpu_tag_t tag;
  } fma_slot_t;

  logic              fma_start;
  fma_slot_t         fma_e2_q;
  fma_slot_t         fma_e3_q;
  xlen_t             fma_result;
  fp_round_t         fma_round;
  logic        [4:0] fma_fflags;
  fpu_result_t       fma_done;

  assign fma_start = ex_live && (ex_rop_q.uop.fu == FU_FMA);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fma_e2_q <= '0;
      fma_e3_q <= '0;
    end else begin
      fma_e2_q.valid <= fma_start;
      fma_e3_q.valid <= fma_e2_q.valid && !(gct_flush_i.valid || op_younger(
          fma_e2_q.tag.gct, fma_e2_q.tag.slot, fxu_redirect_i
      ));
      if (fma_start) begin
        fma_e2_q.tag <= '{gct: ex_rop_q.gct, slot: ex_rop_q.slot, pdst: ex_rop_q.pdst};
      end
      if (fma_e2_q.valid) begin
        fma_e3_q.tag <= fma_e2_q.tag;
      end
    end
  end

  enc_fpu_fma u_fma (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .e1_valid_i       (fma_start),
    .e1_op_i          (ex_fma_op_q),
    .e1_double_i      (ex_double_q[DOUBLE_FMA]),
    .e1_sig_double_i  (ex_double_q[DOUBLE_FMA_SIG+:9]),
    .e1_sig_add_only_i(ex_sig_add_only_q),
    .e1_rm_i          (ex_rm_q),
    .e1_src_a_i       (ex_operand_q[RD_A]),
    .e1_src_b_i       (ex_operand_q[RD_B]),
    .e1_src_c_i       (ex_operand_q[RD_C]),
    .e3_result_o      (fma_result),
    .e3_fflags_o      (fma_fflags),
    .e3_round_o       (fma_round)
  );

  always_comb begin
    fma_done = '0;
    fma_done.valid = fma_e3_q.valid &&
        !(gct_flush_i.valid || op_younger(fma_e3_q.tag.gct, fma_e3_q.tag.slot, fxu_redirect_i));
    fma_done.write_fp = 1'b1;
    fma_done.pdst = fma_e3_q.tag.pdst;
    fma_done.gct = fma_e3_q.tag.gct;
    fma_done.slot = fma_e3_q.tag.slot;
    fma_done.data = fma_result;
    fma_done.fflags = fma_fflags;
    fma_done.fp_round = fma_round;
  end

  // ==========================================================================
  // DIVIDE AND SQUARE ROOT
  // ==========================================================================
  // The divider writes two cycles after it claims the slot. A short op with
  // a reserved slot now in RF or an FMA op now in E2 would land there.
  logic              div_slot_free;
  logic              div_done;
  fpu_tag_t          div_tag;
  xlen_t             div_result;
  logic        [4:0] div_fflags;
  fp_round_t         div_round;
  fpu_tag_t          div_start_tag;
  fpu_result_t       div_finish;
  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker only
  logic              div_busy;
  // verilator lint_on UNUSEDSIGNAL

  assign div_slot_free = !fma_e2_q.valid
                      && !(isu_fp_issue_i.valid && (rf_rop.uop.fu == FU_FMISC)
                           && rf_rop.uop.dst_valid);

  assign div_start_tag = '{gct: ex_rop_q.gct, slot: ex_rop_q.slot, pdst: ex_rop_q.pdst};

  enc_fpu_divsqrt u_divsqrt (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .start_i    (ex_live && (ex_rop_q.uop.fu == FU_FDIV)),
    .op_i       (ex_op),
    .double_i   (ex_double_q[DOUBLE_DIV]),
    .rm_i       (ex_rm_q),
    .src_a_i    (ex_operand_q[RD_A]),
    .src_b_i    (ex_operand_q[RD_B]),
    .tag_i      (div_start_tag),
    .flush_i    (gct_flush_i.valid),
    .redirect_i (fxu_redirect_i),
    .slot_free_i(div_slot_free),
    .busy_o     (div_busy),
    .wakeup_o   (fpu_isu_wakeup_o),
    .done_o     (div_done),
    .tag_o      (div_tag),
    .result_o   (div_result),
    .fflags_o   (div_fflags),
    .round_o    (div_round)
  );

  always_comb begin
    div_finish           = '0;
    div_finish.valid     = div_done;
    div_finish.write_fp  = 1'b1;
    div_finish.pdst      = div_tag.pdst;
    div_finish.gct       = div_tag.gct;
    div_finish.slot      = div_tag.slot;
    div_finish.data      = div_result;
    div_finish.fflags    = div_fflags;
    div_finish.fp_round  = div_round;
  end

  // ==========================================================================
  // LATE FINISHES
  // ==========================================================================
  // The ISU reserves no write slot for FP store data or for a short op
  // without a destination. Such a finish that meets an FMA or divider result
  // waits here for a free slot. The port issues one op a cycle and results
  // come at most two cycles apart in latency, so a few entries are enough.
  localparam int unsigned LATE_DEPTH = 4;

  typedef struct packed {
    logic              valid;
    gct_tag_t          gct;
    logic [SLOT_W-1:0] slot;
    exc_t              exc;
    logic [31:0]       tval;
    logic [4:0]        fflags;
  } late_finish_t;

  late_finish_t [LATE_DEPTH-1:0] late_q;
  late_finish_t [LATE_DEPTH-1:0] late_d;
  logic                          ex_unreserved;
  logic                          slot_taken;
  logic                          late_push;
  logic                          late_pop;
  logic         [LATE_DEPTH-1:0] late_free;
  logic         [LATE_DEPTH-1:0] late_pick;
  // verilator lint_off UNUSEDSIGNAL
  // The valid bit of the picked entry is implied by the pop
  late_finish_t                  late_head;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker only
  logic                          late_full;
  // verilator lint_on UNUSEDSIGNAL

  assign ex_unreserved = (ex_rop_q.uop.fu == FU_STD)
                      || ((ex_rop_q.uop.fu == FU_FMISC) && !ex_rop_q.uop.dst_valid);
  assign slot_taken = fma_done.valid || div_finish.valid;
  assign late_push = ex_result.valid && ex_unreserved && slot_taken;
  assign late_pop = !slot_taken && !ex_result.valid && (late_pick != '0);

  always_comb begin
    late_free = '0;
    late_pick = '0;
    late_head = '0;
    for (int i = LATE_DEPTH - 1; i >= 0; i--) begin
      if (!late_q[i].valid) begin
        late_free    = '0;
        late_free[i] = 1'b1;
      end
    end
    for (int i = LATE_DEPTH - 1; i >= 0; i--) begin
      if (late_q[i].valid) begin
        late_pick    = '0;
        late_pick[i] = 1'b1;
        late_head    = late_q[i];
      end
    end
  end

  assign late_full = (late_free == '0);

  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker only
  logic fma_finishing;
  logic div_finishing;
  logic short_reserved;
  // verilator lint_on UNUSEDSIGNAL

  assign fma_finishing  = fma_done.valid;
  assign div_finishing  = div_finish.valid;
  assign short_reserved = ex_result.valid && !ex_unreserved;

  always_comb begin
    for (int i = 0; i < LATE_DEPTH; i++) begin
      late_d[i] = late_q[i];
      if (late_pop && late_pick[i]) begin
        late_d[i].valid = 1'b0;
      end
      if (late_push && late_free[i]) begin
        late_d[i].valid  = 1'b1;
        late_d[i].gct    = ex_result.gct;
        late_d[i].slot   = ex_result.slot;
        late_d[i].exc    = ex_result.exc;
        late_d[i].tval   = ex_result.tval[31:0];
        late_d[i].fflags = ex_result.fflags;
      end
      if (gct_flush_i.valid || op_younger(late_d[i].gct, late_d[i].slot, fxu_redirect_i)) begin
        late_d[i].valid = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < LATE_DEPTH; i++) begin
        late_q[i].valid <= 1'b0;
      end
    end else begin
      for (int i = 0; i < LATE_DEPTH; i++) begin
        late_q[i].valid <= late_d[i].valid;
        if (late_push && late_free[i]) begin
          late_q[i] <= late_d[i];
        end
      end
    end
  end

  // ==========================================================================
  // WB STAGE
  // ==========================================================================
  // The ISU reserves the write slots of the short pipe and the FMA, and the
  // divider only takes a slot that no reserved op uses
  fpu_result_t wb_d;

  always_comb begin
    wb_d = ex_result;
    if (fma_done.valid) begin
      wb_d = fma_done;
    end else if (div_finish.valid) begin
      wb_d = div_finish;
    end else if (late_pop) begin
      wb_d        = '0;
      wb_d.valid  = 1'b1;
      wb_d.gct    = late_head.gct;
      wb_d.slot   = late_head.slot;
      wb_d.exc    = late_head.exc;
      wb_d.tval   = xlen_t'(late_head.tval);
      wb_d.fflags = late_head.fflags;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_q            <= '0;
      flush_last_q    <= 1'b0;
      redirect_last_q <= '0;
    end else begin
      wb_q            <= wb_d;
      flush_last_q    <= gct_flush_i.valid;
      redirect_last_q <= fxu_redirect_i;
    end
  end

  // Integer to FP conversions finish their rounding here
  xlen_t       int_rounded;
  logic  [4:0] int_rounded_fflags;

  enc_fpu_int_round u_int_round (
    .int_round_i(wb_q.int_round),
    .inverted_i  (wb_q.data),
    .result_o   (int_rounded),
    .fflags_o   (int_rounded_fflags)
  );

  // FMA results finish their rounding here
  xlen_t       fp_rounded;
  logic  [4:0] fp_rounded_fflags;

  enc_fpu_round u_round (
    .double_i     (wb_q.fp_round.is_double),
    .rm_i         (wb_q.fp_round.rm),
    .sign_i       (wb_q.fp_round.sign),
    .exponent_i   (wb_q.fp_round.exponent),
    .shift_i      (wb_q.fp_round.shift),
    .significand_i(wb_q.data),
    .sticky_i     (wb_q.fp_round.sticky),
    .result_o     (fp_rounded),
    .fflags_o     (fp_rounded_fflags)
  );

  always_comb begin
    wb_data   = wb_q.data;
    wb_fflags = wb_q.fflags;
    if (wb_q.int_round.valid) begin
      wb_data   = int_rounded;
      wb_fflags = int_rounded_fflags;
    end else if (wb_q.fp_round.valid) begin
      wb_data   = fp_rounded;
      wb_fflags = fp_rounded_fflags;
    end
  end

  always_comb begin
    fpu_fxu_wb_o            = '0;
    fpu_fxu_wb_o.valid      = wb_live && wb_q.write_int;
    fpu_fxu_wb_o.preg       = wb_q.pdst;
    fpu_fxu_wb_o.data       = wb_q.data;

    fpu_gct_finish_o        = '0;
    fpu_gct_finish_o.valid  = wb_live;
    fpu_gct_finish_o.gct    = wb_q.gct;
    fpu_gct_finish_o.slot   = wb_q.slot;
    fpu_gct_finish_o.exc    = wb_q.exc;
    fpu_gct_finish_o.tval   = wb_q.tval;
    fpu_gct_finish_o.fflags = wb_fflags;
  end

endmodule

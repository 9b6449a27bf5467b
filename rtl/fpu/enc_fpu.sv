// Floating-point unit: FP register file, store data and the short FP pipe.
module enc_fpu
  import enc_pkg::*;
(
    input  logic                          clk_i,
    // verilator lint_off SYNCASYNCNET
    // The bound checker samples the reset in its disable condition
    input  logic                          rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // The rounding mode is read once the FMA and conversions are in place,
    // and only some fields of the other broadcasts are needed.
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
  localparam int unsigned NUM_FP_RD = 2;
  localparam int unsigned FP_PREG_W = $clog2(NUM_PREG_FP);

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
  } fpu_result_t;

  // ==========================================================================
  // STATE
  // ==========================================================================
  xlen_t prf_q[NUM_PREG_FP];
  logic flush_last_q;
  redirect_t redirect_last_q;  // the ISU may still issue in the cycle it sees a redirect
  fpu_result_t wb_q;

  // verilator lint_off UNUSEDSIGNAL
  // Only the tag, slot and valid of the redirect take part in the compare
  function automatic logic uop_younger(gct_tag_t gct, logic [SLOT_W-1:0] slot, redirect_t redirect);
    return redirect.valid &&
        (gct_older(redirect.gct, gct) || ((gct == redirect.gct) && (slot > redirect.slot)));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // REGISTER FILE WRITE PORTS
  // ==========================================================================
  logic  [NUM_FP_WR-1:0] write_valid;
  preg_t [NUM_FP_WR-1:0] write_preg;
  xlen_t [NUM_FP_WR-1:0] write_data;
  logic                  wb_live;

  assign wb_live = wb_q.valid && !gct_flush_i.valid && !uop_younger(
      wb_q.gct, wb_q.slot, fxu_redirect_i
  );

  always_comb begin
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      write_valid[p] = lsu_wb_i[p].valid && lsu_wb_i[p].is_fp;
      write_preg[p]  = lsu_wb_i[p].preg;
      write_data[p]  = lsu_wb_i[p].data;
    end
    write_valid[NUM_LS_PIPES] = wb_live && wb_q.write_fp;
    write_preg[NUM_LS_PIPES]  = wb_q.pdst;
    write_data[NUM_LS_PIPES]  = wb_q.data;
  end

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < NUM_FP_WR; w++) begin
      if (write_valid[w]) begin
        prf_q[write_preg[w][FP_PREG_W-1:0]] <= write_data[w];
      end
    end
  end

  // ==========================================================================
  // RF STAGE: READ WITH BYPASS
  // ==========================================================================
  logic  [NUM_FP_RD-1:0] read_enable;
  preg_t [NUM_FP_RD-1:0] read_preg;
  xlen_t [NUM_FP_RD-1:0] read_data;
  logic                  rf_live;

  assign read_enable[0] = isu_fp_issue_i.rop.uop.src1_valid && isu_fp_issue_i.rop.uop.src1.is_fp;
  assign read_preg[0]   = isu_fp_issue_i.rop.psrc1;
  assign read_enable[1] = isu_fp_issue_i.rop.uop.src2_valid && isu_fp_issue_i.rop.uop.src2.is_fp;
  assign read_preg[1]   = isu_fp_issue_i.rop.psrc2;

  always_comb begin
    for (int r = 0; r < NUM_FP_RD; r++) begin
      read_data[r] = prf_q[read_preg[r][FP_PREG_W-1:0]];
      for (int w = 0; w < NUM_FP_WR; w++) begin
        if (write_valid[w] && (write_preg[w] == read_preg[r])) begin
          read_data[r] = write_data[w];
        end
      end
      if (!read_enable[r]) begin
        read_data[r] = '0;
      end
    end
  end

  assign rf_live = isu_fp_issue_i.valid && !isu_fp_kill_i
                && !gct_flush_i.valid && !flush_last_q
                && !uop_younger(
      isu_fp_issue_i.rop.gct, isu_fp_issue_i.rop.slot, fxu_redirect_i
  ) && !uop_younger(
      isu_fp_issue_i.rop.gct, isu_fp_issue_i.rop.slot, redirect_last_q
  );

  // ==========================================================================
  // EXECUTE STAGE
  // ==========================================================================
  logic                     ex_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  // The branch and load-queue identifiers of the renamed op are not needed
  ren_uop_t                 ex_rop_q;
  // verilator lint_on UNUSEDSIGNAL
  xlen_t    [NUM_FP_RD-1:0] ex_operand_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_valid_q <= 1'b0;
    end else begin
      ex_valid_q <= rf_live;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rf_live) begin
      ex_rop_q     <= isu_fp_issue_i.rop;
      ex_operand_q <= read_data;
    end
  end

  logic              ex_live;
  xlen_t             misc_result;
  logic        [4:0] misc_fflags;
  logic              misc_supported;
  fpu_result_t       ex_result;

  assign ex_live = ex_valid_q && !gct_flush_i.valid && !uop_younger(
      ex_rop_q.gct, ex_rop_q.slot, fxu_redirect_i
  );

  enc_fpu_misc u_misc (
      .op_i         (fp_op_e'(ex_rop_q.uop.op)),
      .double_i     (ex_rop_q.uop.size == SIZE_D),
      .src_a_i      (ex_operand_q[0]),
      .src_b_i      (ex_operand_q[1]),
      .int_operand_i(fxu_fpu_operand_i),
      .result_o     (misc_result),
      .fflags_o     (misc_fflags),
      .supported_o  (misc_supported)
  );

  // FMA, divide, square root and conversions finish as illegal until their
  // datapaths are added. Decode already sends them to this port.
  always_comb begin
    ex_result           = '0;
    ex_result.valid     = ex_live;
    ex_result.pdst      = ex_rop_q.pdst;
    ex_result.gct       = ex_rop_q.gct;
    ex_result.slot      = ex_rop_q.slot;

    fpu_lsu_std_o       = '0;
    fpu_lsu_std_o.sq_id = ex_rop_q.sq_id;
    fpu_lsu_std_o.data  = ex_operand_q[1];

    if (ex_rop_q.uop.exc.valid) begin
      ex_result.exc  = ex_rop_q.uop.exc;
      ex_result.tval = xlen_t'(ex_rop_q.uop.imm);
    end else if (ex_rop_q.uop.fu == FU_STD) begin
      fpu_lsu_std_o.valid = ex_live;
    end else if ((ex_rop_q.uop.fu == FU_FMISC) && misc_supported) begin
      ex_result.write_fp  = ex_rop_q.uop.dst_valid && ex_rop_q.uop.dst.is_fp;
      ex_result.write_int = ex_rop_q.uop.dst_valid && !ex_rop_q.uop.dst.is_fp;
      ex_result.data      = misc_result;
      ex_result.fflags    = misc_fflags;
    end else begin
      ex_result.exc.valid = 1'b1;
      ex_result.exc.cause = EXC_ILLEGAL;
    end
  end

  // ==========================================================================
  // WB STAGE
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_q            <= '0;
      flush_last_q    <= 1'b0;
      redirect_last_q <= '0;
    end else begin
      wb_q            <= ex_result;
      flush_last_q    <= gct_flush_i.valid;
      redirect_last_q <= fxu_redirect_i;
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
    fpu_gct_finish_o.fflags = wb_q.fflags;
  end

  // Divide and square root are not built yet, so nothing is announced
  assign fpu_isu_wakeup_o = '0;

endmodule

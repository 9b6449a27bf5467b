// Fixed-point unit: integer register file, two ALU pipes with branch resolution, multiplier and divider.
module enc_fxu
  import enc_pkg::*;
  import enc_fxu_pkg::*;
(
  input  logic                           clk_i,
  // verilator lint_off SYNCASYNCNET
  // The bound checker samples the reset in its disable condition
  input  logic                           rst_ni,
  // verilator lint_on SYNCASYNCNET
  // verilator lint_off UNUSEDSIGNAL
  // The unit reads only the fields it needs of these broadcasts. The LS and
  // FP kills are ignored because those ports get operand data only, and the
  // LSU and FPU drop the op themselves.
  input  flush_t                         gct_flush_i,
  input  gct_tag_t                       gct_head_i,
  input  ren_group_t                     map_rename_i,
  input  issue_t      [NUM_FX_PIPES-1:0] isu_fx_issue_i,
  input  issue_t      [NUM_LS_PIPES-1:0] isu_ls_issue_i,
  input  issue_t                         isu_fp_issue_i,
  input  logic        [NUM_FX_PIPES-1:0] isu_fx_kill_i,
  input  logic        [NUM_LS_PIPES-1:0] isu_ls_kill_i,
  input  logic                           isu_fp_kill_i,
  // verilator lint_on UNUSEDSIGNAL
  input  wb_t         [NUM_LS_PIPES-1:0] lsu_wb_i,
  input  wb_t                            fpu_fxu_wb_i,
  output xlen_t       [NUM_LS_PIPES-1:0] fxu_lsu_base_o,
  output xlen_t                          fxu_fpu_operand_o,
  output std_t        [NUM_FX_PIPES-1:0] fxu_lsu_std_o,
  output wakeup_t                        fxu_isu_wakeup_o,
  output bq_resolve_t [NUM_FX_PIPES-1:0] fxu_isu_resolve_o,
  output redirect_t                      fxu_redirect_o,
  output finish_t     [NUM_FX_PIPES-1:0] fxu_gct_finish_o,
  output sys_req_t                       fxu_gct_sys_o,
  input  sys_resp_t                      gct_fxu_sys_i,
  output vaddr_t                         fxu_gct_head_pc_o
);

  // ==========================================================================
  // STATE
  // ==========================================================================
  redirect_t redirect_q;
  redirect_t redirect_last_q;  // the ISU may still issue in the cycle it sees a redirect
  logic flush_last_q;

  fxu_result_t [NUM_FX_PIPES-1:0] wb_q;
  xlen_t       [NUM_FX_PIPES-1:0] wb_write_data;

  // ==========================================================================
  // REGISTER FILE WRITE PORTS
  // ==========================================================================
  logic [NUM_INT_WR-1:0] write_valid;
  preg_t [NUM_INT_WR-1:0] write_preg;
  xlen_t [NUM_INT_WR-1:0] write_data;

  always_comb begin
    for (int p = 0; p < NUM_FX_PIPES; p++) begin
      // A flushed op still writes: its register is free until a later
      // dispatch, and keeping the flush off this enable keeps it off the
      // bypass path into EX.
      write_valid[WR_FX0+p] = wb_q[p].valid && wb_q[p].write;
      write_preg[WR_FX0+p] = wb_q[p].pdst;
      write_data[WR_FX0+p] = wb_write_data[p];
    end
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      write_valid[WR_LS0+p] = lsu_wb_i[p].valid && !lsu_wb_i[p].is_fp;
      write_preg[WR_LS0+p]  = lsu_wb_i[p].preg;
      write_data[WR_LS0+p]  = lsu_wb_i[p].data;
    end
    write_valid[WR_FP] = fpu_fxu_wb_i.valid && !fpu_fxu_wb_i.is_fp;
    write_preg[WR_FP]  = fpu_fxu_wb_i.preg;
    write_data[WR_FP]  = fpu_fxu_wb_i.data;

    // Physical register 0 is x0
    for (int w = 0; w < NUM_INT_WR; w++) begin
      if (write_preg[w] == '0) begin
        write_valid[w] = 1'b0;
      end
    end
  end

  // ==========================================================================
  // PC TABLE
  // ==========================================================================
  vaddr_t [NUM_FX_PIPES-1:0] ex_pc;
  vaddr_t [NUM_FX_PIPES-1:0] ex_pc_imm;
  vaddr_t [NUM_FX_PIPES-1:0] ex_link;
  vaddr_t [NUM_FX_PIPES-1:0] ex_fault_pc;
  logic   [NUM_FX_PIPES-1:0] rf_live;
  logic   [NUM_FX_PIPES-1:0][3:0] ex_pc_offset;

  enc_fxu_pc u_pc (
    .clk_i          (clk_i),
    .rename_i       (map_rename_i),
    .head_i         (gct_head_i),
    .head_pc_o      (fxu_gct_head_pc_o),
    .issue_i        (isu_fx_issue_i),
    .live_i         (rf_live),
    .ex_pc_offset_i (ex_pc_offset),
    .ex_pc_o        (ex_pc),
    .ex_pc_imm_o    (ex_pc_imm),
    .ex_link_o      (ex_link),
    .ex_fault_pc_o  (ex_fault_pc)
  );

  // ==========================================================================
  // RF STAGE: READ WITH BYPASS
  // ==========================================================================
  logic  [NUM_INT_RD-1:0] read_enable;
  preg_t [NUM_INT_RD-1:0] read_preg;
  xlen_t [NUM_INT_RD-1:0] file_data;
  xlen_t [NUM_INT_RD-1:0] read_data;

  always_comb begin
    for (int p = 0; p < NUM_FX_PIPES; p++) begin
      read_enable[RD_FX0_A + 2*p] = isu_fx_issue_i[p].rop.uop.src1_valid && !isu_fx_issue_i[p].rop.uop.src1.is_fp;
      read_preg[RD_FX0_A+2*p] = isu_fx_issue_i[p].rop.psrc1;
      read_enable[RD_FX0_B + 2*p] = isu_fx_issue_i[p].rop.uop.src2_valid && !isu_fx_issue_i[p].rop.uop.src2.is_fp;
      read_preg[RD_FX0_B+2*p] = isu_fx_issue_i[p].rop.psrc2;
    end
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      read_enable[RD_LS0 + p] = isu_ls_issue_i[p].rop.uop.src1_valid && !isu_ls_issue_i[p].rop.uop.src1.is_fp;
      read_preg[RD_LS0+p] = isu_ls_issue_i[p].rop.psrc1;
    end
    read_enable[RD_FP] = isu_fp_issue_i.rop.uop.src1_valid && !isu_fp_issue_i.rop.uop.src1.is_fp;
    read_preg[RD_FP]   = isu_fp_issue_i.rop.psrc1;
  end

  // Destination each WB register will hold in the next cycle
  logic [NUM_FX_PIPES-1:0] pending_write;
  preg_t [NUM_FX_PIPES-1:0] pending_preg;
  logic [NUM_INT_RD-1:0][NUM_FX_PIPES-1:0] bypass_select;

  always_comb begin
    for (int r = 0; r < NUM_INT_RD; r++) begin
      for (int p = 0; p < NUM_FX_PIPES; p++) begin
        bypass_select[r][p] = read_enable[r] && (read_preg[r] != '0) && pending_write[p] &&
            (pending_preg[p] == read_preg[r]);
      end
    end
  end

  enc_fxu_rf u_rf (
    .clk_i         (clk_i),
    .write_valid_i (write_valid),
    .write_preg_i  (write_preg),
    .write_data_i  (write_data),
    .read_enable_i (read_enable),
    .read_preg_i   (read_preg),
    .read_data_o   (file_data)
  );

  always_comb begin
    read_data = file_data;

    // The immediate forms read the immediate as source 2, so the ALU has no
    // operand mux behind the bypass
    for (int p = 0; p < NUM_FX_PIPES; p++) begin
      if (!isu_fx_issue_i[p].rop.uop.src2_valid) begin
        read_data[RD_FX0_B+2*p] = {
          {(XLEN - 32) {isu_fx_issue_i[p].rop.uop.imm[31]}}, isu_fx_issue_i[p].rop.uop.imm
        };
      end
    end
  end

  // ==========================================================================
  // RF STAGE: ISSUE FILTER AND PC
  // ==========================================================================
  always_comb begin
    for (int p = 0; p < NUM_FX_PIPES; p++) begin
      rf_live[p] = isu_fx_issue_i[p].valid && !isu_fx_kill_i[p]
                && !gct_flush_i.valid && !flush_last_q
                && !uop_younger(isu_fx_issue_i[p].rop.gct, isu_fx_issue_i[p].rop.slot, redirect_q)
          && !uop_younger(isu_fx_issue_i[p].rop.gct, isu_fx_issue_i[p].rop.slot, redirect_last_q);
    end
  end

  // ==========================================================================
  // EX STAGE REGISTERS
  // ==========================================================================
  logic [NUM_FX_PIPES-1:0] ex_valid_q;
  issue_t [NUM_FX_PIPES-1:0] ex_issue_q;
  xlen_t [NUM_INT_RD-1:0] operand_q;
  logic [NUM_INT_RD-1:0][NUM_FX_PIPES-1:0] bypass_select_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_valid_q <= '0;
    end else begin
      ex_valid_q <= rf_live;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_FX_PIPES; p++) begin
      if (rf_live[p]) begin
        ex_issue_q[p] <= isu_fx_issue_i[p];
      end
    end
    operand_q       <= read_data;
    bypass_select_q <= bypass_select;
  end

  // ==========================================================================
  // EX STAGE: BYPASS FROM WB
  // ==========================================================================
  // The select was found in RF from the destinations due in WB, so only a
  // registered select and a two-way mux sit in front of the ALU.
  xlen_t [NUM_INT_RD-1:0] operand;

  always_comb begin
    for (int r = 0; r < NUM_INT_RD; r++) begin
      operand[r] = operand_q[r];
      for (int p = 0; p < NUM_FX_PIPES; p++) begin
        if (bypass_select_q[r][p]) begin
          operand[r] = wb_q[p].data;
        end
      end
    end
  end

  // The multiplier has its own registered select and mux for FX0's two
  // sources. Its operand bits each drive 64 partial-product gates, and
  // sharing the ALU's mux left them at the end of a slow select tree.
  localparam int unsigned MUL_SOURCES = 2;

  logic  [MUL_SOURCES-1:0][NUM_FX_PIPES-1:0] mul_select_q;
  xlen_t [MUL_SOURCES-1:0]                   mul_operand;

  // The select is cleared unless a multiply enters EX. The multiplier reads
  // its operands only then, and the copy differs from the ALU's select, so
  // synthesis does not merge the two.
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < MUL_SOURCES; k++) begin
      mul_select_q[k] <= (isu_fx_issue_i[0].rop.uop.fu == FU_MUL) ? bypass_select[RD_FX0_A+k] : '0;
    end
  end

  always_comb begin
    for (int k = 0; k < MUL_SOURCES; k++) begin
      mul_operand[k] = operand_q[RD_FX0_A+k];
      for (int p = 0; p < NUM_FX_PIPES; p++) begin
        if (mul_select_q[k][p]) begin
          mul_operand[k] = wb_q[p].data;
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_LS_PIPES; p++) begin : g_ls_base
    assign fxu_lsu_base_o[p] = operand[RD_LS0+p];
  end

  assign fxu_fpu_operand_o = operand[RD_FP];

  // ==========================================================================
  // EX STAGE: EXECUTE
  // ==========================================================================
  xlen_t       [NUM_FX_PIPES-1:0] alu_result;
  logic        [NUM_FX_PIPES-1:0] branch_taken;
  vaddr_t      [NUM_FX_PIPES-1:0] branch_target;
  vaddr_t      [NUM_FX_PIPES-1:0] branch_next_pc;
  logic        [NUM_FX_PIPES-1:0] branch_mispredict;
  br_kind_e    [NUM_FX_PIPES-1:0] branch_kind;
  logic        [NUM_FX_PIPES-1:0] mispredict;
  fxu_result_t [NUM_FX_PIPES-1:0] ex_result;
  logic                           mul_start;
  logic                           div_start;

  for (genvar p = 0; p < NUM_FX_PIPES; p++) begin : g_pc_offset
    assign ex_pc_offset[p] = ex_issue_q[p].rop.uop.pc_offset;
  end

  for (genvar p = 0; p < NUM_FX_PIPES; p++) begin : g_alu
    enc_fxu_alu u_alu (
      .uop_i            (ex_issue_q[p].rop.uop),
      .pc_imm_i         (ex_pc_imm[p]),
      .link_i           (ex_link[p]),
      .src_a_i          (operand[RD_FX0_A+2*p]),
      .src_b_i          (operand[RD_FX0_B+2*p]),
      .pred_taken_i     (ex_issue_q[p].pred_taken),
      .pred_target_i    (ex_issue_q[p].pred_target),
      .result_o         (alu_result[p]),
      .taken_o          (branch_taken[p]),
      .target_o         (branch_target[p]),
      .next_pc_o        (branch_next_pc[p]),
      .mispredict_o     (branch_mispredict[p]),
      .kind_o           (branch_kind[p])
    );
  end

  enc_fxu_ex u_ex (
    .valid_i             (ex_valid_q),
    .issue_i             (ex_issue_q),
    .flush_i             (gct_flush_i.valid),
    .redirect_i          (redirect_q),
    .operand_i           (operand),
    .alu_result_i        (alu_result),
    .branch_taken_i      (branch_taken),
    .branch_target_i     (branch_target),
    .branch_mispredict_i (branch_mispredict),
    .fault_pc_i          (ex_fault_pc),
    .sys_resp_i          (gct_fxu_sys_i),
    .result_o            (ex_result),
    .mispredict_o        (mispredict),
    .std_o               (fxu_lsu_std_o),
    .resolve_o           (fxu_isu_resolve_o),
    .sys_o               (fxu_gct_sys_o),
    .mul_start_o         (mul_start),
    .div_start_o         (div_start)
  );

  // ==========================================================================
  // MULTIPLIER AND DIVIDER
  // ==========================================================================
  fxu_tag_t    long_tag;
  fxu_result_t mul_result;
  fxu_result_t div_result;
  logic        mul_stage1_valid;
  logic        mul_stage2_valid;
  // verilator lint_off UNUSEDSIGNAL
  // Only the destinations of these tags feed the bypass select
  fxu_tag_t    mul_stage2_tag;
  logic        div_writing;
  fxu_tag_t    div_tag;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker only
  logic        div_busy;
  logic        div_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic        div_slot_free;

  assign long_tag.gct       = ex_issue_q[0].rop.gct;
  assign long_tag.slot      = ex_issue_q[0].rop.slot;
  assign long_tag.dst_valid = ex_issue_q[0].rop.uop.dst_valid;
  assign long_tag.pdst      = ex_issue_q[0].rop.pdst;

  enc_fxu_mul u_mul (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_i       (mul_start),
    .op_i          (ex_issue_q[0].rop.uop.op),
    .src_a_i       (mul_operand[0]),
    .src_b_i       (mul_operand[1]),
    .tag_i         (long_tag),
    .flush_i       (gct_flush_i.valid),
    .redirect_i    (redirect_q),
    .stage1_valid_o(mul_stage1_valid),
    .stage2_valid_o(mul_stage2_valid),
    .stage2_tag_o  (mul_stage2_tag),
    .result_o      (mul_result)
  );

  // The divider writes two cycles after it claims the slot. Only a
  // one-cycle op now in RF on FX0 or a product now in stage 1 can land
  // there. An op without a destination does not block it, because it can
  // finish through the finish queue instead.
  assign div_slot_free = !mul_stage1_valid
                      && !(isu_fx_issue_i[0].valid && isu_fx_issue_i[0].rop.uop.dst_valid
                           && (isu_fx_issue_i[0].rop.uop.fu != FU_MUL)
                           && (isu_fx_issue_i[0].rop.uop.fu != FU_DIV));

  enc_fxu_div u_div (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .start_i    (div_start),
    .op_i       (ex_issue_q[0].rop.uop.op),
    .src_a_i    (operand[RD_FX0_A]),
    .src_b_i    (operand[RD_FX0_B]),
    .tag_i      (long_tag),
    .flush_i    (gct_flush_i.valid),
    .redirect_i (redirect_q),
    .slot_free_i(div_slot_free),
    .busy_o     (div_busy),
    .ready_o    (div_ready),
    .writing_o  (div_writing),
    .tag_o      (div_tag),
    .wakeup_o   (fxu_isu_wakeup_o),
    .result_o   (div_result)
  );

  // PENDING WB DESTINATIONS
  always_comb begin
    for (int p = 0; p < NUM_FX_PIPES; p++) begin
      pending_write[p] = ex_valid_q[p] && ex_issue_q[p].rop.uop.dst_valid &&
          (ex_issue_q[p].rop.uop.fu != FU_MUL) && (ex_issue_q[p].rop.uop.fu != FU_DIV);
      pending_preg[p] = ex_issue_q[p].rop.pdst;
    end
    if (mul_stage2_valid) begin
      pending_write[0] = mul_stage2_tag.dst_valid;
      pending_preg[0]  = mul_stage2_tag.pdst;
    end else if (div_writing) begin
      pending_write[0] = div_tag.dst_valid;
      pending_preg[0]  = div_tag.pdst;
    end
  end

  // ==========================================================================
  // WB STAGE
  // ==========================================================================
  fxu_result_t [NUM_FX_PIPES-1:0] wb_d;
  fxu_result_t                    late_finish;
  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker only
  logic                           finish_queue_full;
  // verilator lint_on UNUSEDSIGNAL

  // The ISU reserves FX0's write slot only for ops with a destination, so a
  // store-data op or a branch without a link can reach WB together with a
  // product. It then finishes later through the finish queue.
  always_comb begin
    wb_d        = ex_result;
    late_finish = '0;
    if (mul_result.valid || div_result.valid) begin
      wb_d[0]     = mul_result.valid ? mul_result : div_result;
      late_finish = ex_result[0];
    end
  end

  enc_fxu_wb u_wb (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .wb_i          (wb_d),
    .late_finish_i (late_finish),
    .flush_i       (gct_flush_i.valid),
    .redirect_i    (redirect_q),
    .wb_o          (wb_q),
    .write_data_o  (wb_write_data),
    .queue_full_o  (finish_queue_full),
    .finish_o      (fxu_gct_finish_o)
  );

  // ==========================================================================
  // REDIRECT
  // ==========================================================================
  logic      pick_second;
  redirect_t redirect_d;

  assign pick_second = mispredict[1] && (!mispredict[0] || uop_older(
      ex_issue_q[1].rop.gct, ex_issue_q[1].rop.slot, ex_issue_q[0].rop.gct, ex_issue_q[0].rop.slot
  ));

  always_comb begin
    automatic int unsigned p = pick_second ? 1 : 0;
    redirect_d         = '0;
    redirect_d.valid   = mispredict[0] || mispredict[1];
    redirect_d.gct     = ex_issue_q[p].rop.gct;
    redirect_d.slot    = ex_issue_q[p].rop.slot;
    redirect_d.bq_id   = ex_issue_q[p].rop.bq_id;
    redirect_d.lq_id   = ex_issue_q[p].rop.lq_id;
    redirect_d.sq_id   = ex_issue_q[p].rop.sq_id;
    redirect_d.target  = branch_next_pc[p];
    redirect_d.br_pc   = ex_pc[p];
    redirect_d.br_kind = branch_kind[p];
    redirect_d.taken   = branch_taken[p];
    redirect_d.meta    = ex_issue_q[p].meta;
    redirect_d.rvc     = ex_issue_q[p].rop.uop.rvc;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      redirect_q      <= '0;
      redirect_last_q <= '0;
      flush_last_q    <= 1'b0;
    end else begin
      redirect_q      <= redirect_d;
      redirect_last_q <= redirect_q;
      flush_last_q    <= gct_flush_i.valid;
    end
  end

  assign fxu_redirect_o = redirect_q;

endmodule

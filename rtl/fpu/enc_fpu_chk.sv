// Assertions of the floating-point unit, bound into enc_fpu.
module enc_fpu_chk
  import enc_pkg::*;
  import enc_fpu_pkg::*;
(
  // verilator lint_off UNUSEDSIGNAL
  // Each property reads a few fields of these structs
  input logic                       clk_i,
  input logic                       rst_ni,
  input issue_t                     isu_fp_issue_i,
  input flush_t                     gct_flush_i,
  input redirect_t                  fxu_redirect_i,
  input wb_t                        fpu_fxu_wb_o,
  input std_t                       fpu_lsu_std_o,
  input finish_t                    fpu_gct_finish_o,
  input logic      [NUM_LS_PIPES:0] write_valid,
  input preg_t     [NUM_LS_PIPES:0] write_preg,
  input logic                       fma_finishing,
  input logic                       div_finishing,
  input logic                       short_reserved,
  input logic                       late_push,
  input logic                       late_full,
  input logic                       div_busy,
  input wakeup_t                    fpu_isu_wakeup_o,
  input logic                       rf_live,
  input logic                       rf_uses_rm,
  input round_mode_e                rf_rm
  // verilator lint_on UNUSEDSIGNAL
);

  // ==========================================================================
  // PORTS
  // ==========================================================================
  a_int_write_finishes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fpu_fxu_wb_o.valid |-> fpu_gct_finish_o.valid && !fpu_gct_finish_o.exc.valid);

  a_int_write_not_x0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fpu_fxu_wb_o.valid |-> (fpu_fxu_wb_o.preg != '0) && !fpu_fxu_wb_o.is_fp);

  a_fp_preg_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    isu_fp_issue_i.valid |-> (32'(isu_fp_issue_i.rop.psrc1) < NUM_PREG_FP) || !isu_fp_issue_i.rop.uop.src1.is_fp);

  a_finish_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fpu_gct_finish_o.valid |-> !$isunknown(
      {fpu_gct_finish_o.gct, fpu_gct_finish_o.slot, fpu_gct_finish_o.fflags}
  ));

  a_std_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fpu_lsu_std_o.valid |-> !$isunknown(
      fpu_lsu_std_o.sq_id
  ));

  // ==========================================================================
  // WRITE SLOTS
  // ==========================================================================
  a_one_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {fma_finishing, div_finishing, short_reserved}
  ));

  a_late_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_push |-> !late_full);

  // A flush or an older mispredict may cancel the announced result
  a_div_wakeup_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fpu_isu_wakeup_o.valid |=> div_finishing || gct_flush_i.valid || fxu_redirect_i.valid);

  a_div_wakeup_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fpu_isu_wakeup_o.valid |-> div_busy);

  // ==========================================================================
  // ROUNDING MODE
  // ==========================================================================
  // The IDU traps a reserved frm at decode, so the unit has no check of its own
  a_rm_defined :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rf_live && rf_uses_rm |-> (rf_rm <= RM_RMM));

  // ==========================================================================
  // REGISTER FILE
  // ==========================================================================
  for (genvar w = 0; w < NUM_LS_PIPES + 1; w++) begin : g_write
    for (genvar v = w + 1; v < NUM_LS_PIPES + 1; v++) begin : g_pair
      a_one_writer :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(write_valid[w] && write_valid[v] && (write_preg[w] == write_preg[v])));
    end
  end

endmodule

bind enc_fpu enc_fpu_chk u_chk (.*);

// Assertions on the issue unit, bound into enc_isu.
module enc_isu_chk
  import enc_pkg::*;
  import enc_isu_pkg::*;
(
  // The checker reads a few fields of each struct
  /* verilator lint_off UNUSEDSIGNAL */
  input logic                                 clk_i,
  input logic                                 rst_ni,
  input flush_t                               gct_flush_i,
  input gct_tag_t                             gct_head_i,
  input disp_group_t                          idu_dispatch_i,
  input ren_group_t                           map_rename_i,
  input logic                                 payload_write_q,
  input logic [ISU_SIDES-1:0][ISU_CNT_W-1:0]  isu_idu_free_o,
  input logic [ISU_SIDES-1:0][BQ_IDX_W-1:0]   isu_idu_bq_free_o,
  input issue_t [NUM_FX_PIPES-1:0]            isu_fx_issue_o,
  input issue_t [NUM_LS_PIPES-1:0]            isu_ls_issue_o,
  input issue_t                               isu_fp_issue_o,
  input logic [NUM_FX_PIPES-1:0]              isu_fx_kill_o,
  input logic [NUM_LS_PIPES-1:0]              isu_ls_kill_o,
  input logic                                 isu_fp_kill_o,
  input recycle_t [NUM_LS_PIPES-1:0]          lsu_isu_recycle_i,
  input logic [ISU_SIDES-1:0][ISU_CNT_W-1:0]  pending,
  input logic [ISU_SIDES-1:0]                 bq_alloc,
  input logic [ISU_SIDES-1:0]                 fp_take,
  input select_t [ISU_SIDES-1:0]              fx_select
  /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking cb @(posedge clk_i);
  endclocking

  // Reset only gates the properties here; no flop of the checker uses it
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // ==========================================================================
  // DISPATCH
  // ==========================================================================
  for (genvar s = 0; s < ISU_SIDES; s++) begin : g_side
    a_free_range :
    assert property (isu_idu_free_o[s] <= ISU_CNT_W'(ISU_DEPTH));
    a_bq_free_range :
    assert property (isu_idu_bq_free_o[s] <= BQ_IDX_W'(BQ_DEPTH));
    a_dispatch_fits :
    assert property (
      idu_dispatch_i.valid |-> (pending[s] <= isu_idu_free_o[s]) && (pending[s] <= ISU_CNT_W'(SLOTS)));
    a_bq_fits :
    assert property (bq_alloc[s] |-> (isu_idu_bq_free_o[s] != '0));
  end

  // ==========================================================================
  // SELECT
  // ==========================================================================
  // Every renamed group writes its payload row
  a_payload_written :
  assert property (map_rename_i.valid |-> payload_write_q);

  // The integer ready table has no read port for a third source
  for (genvar k = 0; k < SLOTS; k++) begin : g_src3
    a_src3_fp :
    assert property (
      map_rename_i.valid && map_rename_i.uop[k].uop.valid && map_rename_i.uop[k].uop.src3_valid
      |-> map_rename_i.uop[k].uop.src3.is_fp);
  end

  a_fp_one_side :
  assert property (!(fp_take[0] && fp_take[1]));

  a_fx1_alu_only :
  assert property (
    isu_fx_issue_o[1].valid |-> !(isu_fx_issue_o[1].rop.uop.fu inside {FU_MUL, FU_DIV, FU_SYS}));

  a_flush_quiet :
  assert property (
    gct_flush_i.valid |=> !isu_fx_issue_o[0].valid && !isu_fx_issue_o[1].valid &&
                          !isu_ls_issue_o[0].valid && !isu_ls_issue_o[1].valid &&
                          !isu_fp_issue_o.valid);

  a_head_only :
  assert property (
    isu_fx_issue_o[0].valid &&
    (isu_fx_issue_o[0].rop.uop.at_head || (isu_fx_issue_o[0].rop.uop.fu == FU_SYS))
    |-> isu_fx_issue_o[0].rop.gct == $past(
      gct_head_i
  ));

  for (genvar p = 0; p < NUM_LS_PIPES; p++) begin : g_ls
    a_recycle_port :
    assert property (lsu_isu_recycle_i[p].valid |=> !isu_ls_issue_o[p].valid);
    a_ls_kill :
    assert property (isu_ls_kill_o[p] |-> isu_ls_issue_o[p].valid);
  end

  for (genvar f = 0; f < NUM_FX_PIPES; f++) begin : g_fx
    a_fx_kill :
    assert property (isu_fx_kill_o[f] |-> isu_fx_issue_o[f].valid);
    a_fx_replaced :
    assert property (
      fx_select[f].live && fx_select[f].replaced |=> isu_fx_issue_o[f].valid || $past(
        gct_flush_i.valid
    ));
  end

  a_fp_kill :
  assert property (isu_fp_kill_o |-> isu_fp_issue_o.valid);

endmodule

bind enc_isu enc_isu_chk u_chk (.*);

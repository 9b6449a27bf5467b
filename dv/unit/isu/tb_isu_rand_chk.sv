// Handshake assertions of the random issue-unit testbench, bound into enc_isu.
module tb_isu_rand_chk
  import enc_pkg::*;
(
  input logic                                 clk_i,
  input logic                                 rst_ni,
  input flush_t                               gct_flush_i,
  input redirect_t                            fxu_redirect_i,
  input complete_t                            gct_complete_i,
  input disp_group_t                          idu_dispatch_i,
  input ren_group_t                           map_rename_i,
  input logic [ISU_SIDES-1:0][ISU_CNT_W-1:0]  isu_idu_free_o,
  input logic [ISU_SIDES-1:0][BQ_IDX_W-1:0]   isu_idu_bq_free_o,
  input issue_t [NUM_FX_PIPES-1:0]            isu_fx_issue_o,
  input issue_t [NUM_LS_PIPES-1:0]            isu_ls_issue_o,
  input issue_t                               isu_fp_issue_o,
  input logic [NUM_FX_PIPES-1:0]              isu_fx_kill_o,
  input logic [NUM_LS_PIPES-1:0]              isu_ls_kill_o,
  input logic                                 isu_fp_kill_o,
  input recycle_t [NUM_LS_PIPES-1:0]          lsu_isu_recycle_i,
  input bp_train_t                            isu_bpu_train_o
);

  // ==========================================================================
  // DISPATCH AND COUNTS
  // ==========================================================================
  function automatic int side_count(disp_group_t group, int side);
    int n;
    n = 0;
    for (int i = 0; i < SLOTS; i++) begin
      if (group.uop[i].valid && (int'(group.uop[i].side) == side)) n++;
    end
    return n;
  endfunction

  for (genvar s = 0; s < ISU_SIDES; s++) begin : g_side
    a_dispatch_fits: assert property (@(posedge clk_i) disable iff (!rst_ni)
      idu_dispatch_i.valid |-> (side_count(idu_dispatch_i, s) <= int'(isu_idu_free_o[s])));
    a_free_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(isu_idu_free_o[s]) <= ISU_DEPTH);
    a_bq_free_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(isu_idu_bq_free_o[s]) <= BQ_DEPTH);
  end

  a_no_dispatch_in_flush: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (gct_flush_i.valid || fxu_redirect_i.valid) |-> !(idu_dispatch_i.valid || map_rename_i.valid));

  // ==========================================================================
  // ISSUE PORTS
  // ==========================================================================
  a_flush_issues_nothing: assert property (@(posedge clk_i) disable iff (!rst_ni)
    gct_flush_i.valid |=> !(isu_fx_issue_o[0].valid || isu_fx_issue_o[1].valid
                            || isu_ls_issue_o[0].valid || isu_ls_issue_o[1].valid
                            || isu_fp_issue_o.valid));

  for (genvar p = 0; p < NUM_LS_PIPES; p++) begin : g_ls
    a_recycle_takes_port: assert property (@(posedge clk_i) disable iff (!rst_ni)
      lsu_isu_recycle_i[p].valid |=> !isu_ls_issue_o[p].valid);
    a_ls_class: assert property (@(posedge clk_i) disable iff (!rst_ni)
      isu_ls_issue_o[p].valid |-> (isu_ls_issue_o[p].rop.uop.fu inside {FU_LD, FU_STA}));
    a_ls_side: assert property (@(posedge clk_i) disable iff (!rst_ni)
      isu_ls_issue_o[p].valid |-> (int'(isu_ls_issue_o[p].rop.uop.side) == p));
    a_ls_kill_names_op: assert property (@(posedge clk_i) disable iff (!rst_ni)
      isu_ls_kill_o[p] |-> isu_ls_issue_o[p].valid);
  end

  for (genvar p = 0; p < NUM_FX_PIPES; p++) begin : g_fx
    a_fx_class: assert property (@(posedge clk_i) disable iff (!rst_ni)
      isu_fx_issue_o[p].valid |-> (isu_fx_issue_o[p].rop.uop.fu inside
                                   {FU_ALU, FU_BR, FU_STD, FU_MUL, FU_DIV, FU_SYS}));
    a_fx_side: assert property (@(posedge clk_i) disable iff (!rst_ni)
      isu_fx_issue_o[p].valid |-> (int'(isu_fx_issue_o[p].rop.uop.side) == p));
    a_fx_kill_names_op: assert property (@(posedge clk_i) disable iff (!rst_ni)
      isu_fx_kill_o[p] |-> isu_fx_issue_o[p].valid);
  end

  a_fx1_no_long_ops: assert property (@(posedge clk_i) disable iff (!rst_ni)
    isu_fx_issue_o[1].valid |-> !(isu_fx_issue_o[1].rop.uop.fu inside {FU_MUL, FU_DIV, FU_SYS}));

  a_fp_class: assert property (@(posedge clk_i) disable iff (!rst_ni)
    isu_fp_issue_o.valid |-> (isu_fp_issue_o.rop.uop.fu inside {FU_FMA, FU_FMISC, FU_FDIV, FU_STD}));
  a_fp_kill_names_op: assert property (@(posedge clk_i) disable iff (!rst_ni)
    isu_fp_kill_o |-> isu_fp_issue_o.valid);

  // ==========================================================================
  // TRAINING
  // ==========================================================================
  a_train_follows_complete: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (gct_complete_i.valid && gct_complete_i.has_branch) |=> isu_bpu_train_o.valid);
  a_train_only_after_complete: assert property (@(posedge clk_i) disable iff (!rst_ni)
    isu_bpu_train_o.valid |-> $past(gct_complete_i.valid && gct_complete_i.has_branch));

endmodule

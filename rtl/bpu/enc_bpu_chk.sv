// Assertions of the branch prediction unit, bound into enc_bpu.
/* verilator lint_off UNUSEDSIGNAL */  // a checker reads only the fields it checks
/* verilator lint_off SYNCASYNCNET */  // the asynchronous reset also disables the properties
module enc_bpu_chk
  import enc_pkg::*;
  import enc_bpu_pkg::*;
(
  input logic                     clk_i,
  input logic                     rst_ni,
  input logic                     redirect_valid,
  input logic                     redirect_stop,
  input logic                     walk_active_q,
  input logic                     search_go,
  input logic                     search_stop_q,
  input logic                     update_read_grant,
  input logic                     update_write_grant,
  input logic                     ftq_push,
  input logic       [FTQ_IDX_W:0] ftq_count,
  input logic                     b1_valid_q,
  input logic                     b2_valid_q,
  input logic                     b2_taken,
  input logic                     b2_restart,
  input logic                     b1_steer,
  input logic                     use_second,
  input btb_entry_t               b2_first_q,
  input logic                     ras_push,
  input logic                     ras_pop,
  input logic                     redirect_repair,
  input ftq_entry_t               b2_entry,
  input ftq_entry_t               bpu_ifu_ftq_o,
  input logic                     bpu_ifu_ftq_valid_o,
  input logic                     ifu_bpu_ftq_ready_i,
  input prefetch_t                bpu_ifu_prefetch_o
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // FTQ HANDSHAKE
  // ==========================================================================
  a_ftq_hold :
  assert property (
    (bpu_ifu_ftq_valid_o && !ifu_bpu_ftq_ready_i && !redirect_valid) ##1 !redirect_valid
    |-> bpu_ifu_ftq_valid_o && $stable(
      bpu_ifu_ftq_o
  ));

  a_ftq_no_overflow :
  assert property (ftq_count <= (FTQ_IDX_W + 1)'(FTQ_DEPTH));

  a_ftq_push_room :
  assert property (
    ftq_push |-> (ftq_count < (FTQ_IDX_W + 1)'(FTQ_DEPTH))
                 || (bpu_ifu_ftq_valid_o && ifu_bpu_ftq_ready_i));

  a_ftq_quiet_redirect :
  assert property (redirect_valid |-> !bpu_ifu_ftq_valid_o);

  a_ftq_quiet_walk :
  assert property (walk_active_q |-> !bpu_ifu_ftq_valid_o && !search_go);

  // ==========================================================================
  // ENTRY SHAPE
  // ==========================================================================
  // A block in the last page ends at 2^64 and its end wraps to zero, so the
  // length is taken modulo 2^64. The longest is a 4-byte branch in the last
  // halfword of a block that starts on its boundary.
  vaddr_t entry_length;

  assign entry_length = b2_entry.end_pc - b2_entry.start_pc;

  a_entry_range :
  assert property (
    b2_valid_q |-> (entry_length != '0) && (entry_length <= VADDR_W'((1 << BLOCK_OFF_W) + 2))
                   && (b2_entry.taken || (b2_entry.end_pc[BLOCK_OFF_W-1:0] == '0)));

  a_taken_length :
  assert property (
    b2_valid_q && b2_taken |-> (b2_entry.end_pc == b2_entry.br_pc + 64'd2)
                               || (b2_entry.end_pc == b2_entry.br_pc + 64'd4));

  a_second_after_cond :
  assert property (b2_valid_q && use_second |-> b2_first_q.kind == BRK_COND);

  a_entry_branch :
  assert property (
    b2_valid_q && b2_taken |-> (b2_entry.br_pc >= b2_entry.start_pc)
                                 && (b2_entry.br_pc[VADDR_W-1:BLOCK_OFF_W]
                                     == b2_entry.start_pc[VADDR_W-1:BLOCK_OFF_W]));

  // ==========================================================================
  // BTB SLOT
  // ==========================================================================
  a_slot_one :
  assert property ($onehot0({search_go, update_read_grant, update_write_grant}));

  a_redirect_searches :
  assert property (redirect_valid && !redirect_stop && !walk_active_q |-> search_go);

  a_stop_holds :
  assert property (search_stop_q && !redirect_valid |-> !search_go);

  a_restart_idles :
  assert property (b2_restart && !redirect_valid |-> !search_go);

  a_steer_live :
  assert property (b1_steer |-> b1_valid_q && !redirect_valid && !b2_restart);

  // ==========================================================================
  // RETURN STACK
  // ==========================================================================
  a_ras_one_op :
  assert property (!(ras_push && ras_pop));

  a_ras_quiet_flush :
  assert property (redirect_valid && !redirect_repair |-> !ras_push && !ras_pop);

  // ==========================================================================
  // PREFETCH
  // ==========================================================================
  a_prefetch_after_taken :
  assert property (bpu_ifu_prefetch_o.valid |-> $past(ftq_push && b2_taken));

  c_prefetch :
  cover property (bpu_ifu_prefetch_o.valid);

  // ==========================================================================
  // COVERAGE
  // ==========================================================================
  c_ftq_full :
  cover property (ftq_count == (FTQ_IDX_W + 1)'(FTQ_DEPTH));
  c_bypass :
  cover property (ftq_push && (ftq_count == '0) && ifu_bpu_ftq_ready_i);
  c_update_beats_search :
  cover property (update_write_grant && b1_valid_q);
  c_taken :
  cover property (b2_valid_q && b2_taken);
  c_steer_kept :
  cover property (b1_steer ##1 (b2_valid_q && b2_taken && !b2_restart));
  c_steer_undone :
  cover property (b1_steer ##1 b2_restart);
  c_second :
  cover property (b2_valid_q && use_second && b2_taken);
  c_ras_repair_push :
  cover property (redirect_repair && ras_push);

endmodule

bind enc_bpu enc_bpu_chk u_chk (
  .*,
  .ftq_push  (u_b2.ftq_push),
  .b2_taken  (u_b2.b2_taken),
  .use_second(u_b2.use_second),
  .ras_push  (u_b2.ras_push),
  .ras_pop   (u_b2.ras_pop),
  .b2_entry  (u_b2.b2_entry)
);

// Assertions of the fixed-point unit, bound into enc_fxu.
module enc_fxu_chk
  import enc_pkg::*;
  import enc_fxu_pkg::*;
(
  // verilator lint_off UNUSEDSIGNAL
  // Each property reads a few fields of these structs
  input logic                           clk_i,
  input logic                           rst_ni,
  input issue_t      [NUM_FX_PIPES-1:0] isu_fx_issue_i,
  input fxu_result_t [NUM_FX_PIPES-1:0] ex_result,
  input fxu_result_t                    mul_result,
  input fxu_result_t                    div_result,
  input logic        [  NUM_INT_WR-1:0] write_valid,
  input preg_t       [  NUM_INT_WR-1:0] write_preg,
  input logic                           div_busy,
  input logic                           div_ready,
  input logic                           div_slot_free,
  input fxu_tag_t                       div_tag,
  input logic                           finish_queue_full,
  input fxu_result_t                    late_finish,
  input logic                           div_start,
  input flush_t                         gct_flush_i,
  input redirect_t                      redirect_q,
  input wakeup_t                        fxu_isu_wakeup_o,
  input redirect_t                      fxu_redirect_o,
  input finish_t     [NUM_FX_PIPES-1:0] fxu_gct_finish_o,
  input sys_req_t                       fxu_gct_sys_o
  // verilator lint_on UNUSEDSIGNAL
);

  // ==========================================================================
  // FX0 WRITE PORT
  // ==========================================================================
  // The ISU reservation and the divider slot check keep results apart
  a_fx0_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(mul_result.valid && div_result.valid));

  // Only ops without a destination may be pushed aside into the finish queue
  a_late_finish_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_finish.valid |-> !late_finish.write);

  a_finish_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_finish.valid |-> !finish_queue_full);

  // A flush or an older mispredict may cancel the announced divide
  a_div_wakeup_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fxu_isu_wakeup_o.valid |=> div_result.valid || !div_busy || gct_flush_i.valid
                               || redirect_q.valid);

  a_div_one_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_start |-> !div_busy);

  // ==========================================================================
  // DIVIDE LATENCY
  // ==========================================================================
  // The age counts the cycles since the start in EX, leaving out those in
  // which the result waits for a taken write slot. A divide of 32 digits
  // writes at age 19 (22 cycles from issue to WB).
  localparam int unsigned DIV_AGE_W = 7;
  localparam int unsigned DIV_AGE_MAX = XLEN / 4 + 3;

  logic [DIV_AGE_W-1:0] div_age_q;
  logic                 div_written_q;
  logic                 div_abort;

  assign div_abort = div_busy && (gct_flush_i.valid || uop_younger(
      div_tag.gct, div_tag.slot, redirect_q
  ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_age_q     <= '0;
      div_written_q <= 1'b0;
    end else if (div_start) begin
      div_age_q     <= DIV_AGE_W'(1);
      div_written_q <= 1'b0;
    end else begin
      if (div_busy && !(div_ready && !div_slot_free) && (div_age_q != '1)) begin
        div_age_q <= div_age_q + 1'b1;
      end
      if (div_result.valid) begin
        div_written_q <= 1'b1;
      end
    end
  end

  a_div_within_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    div_busy |-> (div_age_q <= DIV_AGE_W'(DIV_AGE_MAX)));

  a_div_one_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_result.valid |-> !div_written_q);

  a_div_result_or_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      div_busy
  ) |-> div_written_q || $past(
      div_abort
  ));

  // ==========================================================================
  // REGISTER FILE
  // ==========================================================================
  for (genvar w = 0; w < NUM_INT_WR; w++) begin : g_write
    a_no_x0_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_valid[w] |-> (write_preg[w] != '0));

    for (genvar v = w + 1; v < NUM_INT_WR; v++) begin : g_pair
      a_one_writer :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(write_valid[w] && write_valid[v] && (write_preg[w] == write_preg[v])));
    end
  end

  // ==========================================================================
  // STEERING
  // ==========================================================================
  a_fx1_steering :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    isu_fx_issue_i[1].valid |-> !(isu_fx_issue_i[1].rop.uop.fu inside {FU_MUL, FU_DIV, FU_SYS}));

  // ==========================================================================
  // OUTPUTS
  // ==========================================================================
  a_redirect_even :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fxu_redirect_o.valid |-> !fxu_redirect_o.target[0]);

  a_finish_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fxu_gct_finish_o[0].valid |-> !$isunknown(
      {fxu_gct_finish_o[0].gct, fxu_gct_finish_o[0].slot}
  ));

  a_sys_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fxu_gct_sys_o.valid |-> !$isunknown(
      fxu_gct_sys_o.op
  ));

endmodule

bind enc_fxu enc_fxu_chk u_chk (.*);

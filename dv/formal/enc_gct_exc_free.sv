// Oldest-exception record cut free for the completion table proofs: its record is a free input of the harness.
module enc_gct_exc
  import enc_pkg::*;
  import enc_gct_pkg::*;
(
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  gct_tag_t                        head_i,
  input  gct_tag_t                        tail_i,
  input  logic [GCT_DEPTH-1:0][SLOTS-1:0] live_i,
  input  finish_t [FINISH_BUSES-1:0]      finish_i,
  input  exc_record_t                     sys_report_i,
  input  order_flush_t                    order_i,
  input  logic                            dispatch_i,
  input  disp_group_t                     dispatch_group_i,
  input  redirect_t                       redirect_i,
  input  logic                            flush_i,
  input  logic                            complete_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output exc_record_t                     exc_o,
  output logic                            head_report_o
);

  assign exc_o         = enc_gct_formal.exc_record_i;
  assign head_report_o = enc_gct_formal.head_report_i;

endmodule

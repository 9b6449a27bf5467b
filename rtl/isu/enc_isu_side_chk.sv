// Assertions on the registered requests of one issue side, bound into enc_isu_side.
module enc_isu_side_chk
  import enc_pkg::*;
  import enc_isu_pkg::*;
(
  input logic                                       clk_i,
  input logic                                       rst_ni,
  input logic [ISU_DEPTH-1:0]                       valid_q,
  input logic [ISU_DEPTH-1:0]                       issued_q,
  input logic [ISU_DEPTH-1:0][NUM_SRC-1:0]          ready_q,
  input logic [NUM_PORT_CLASSES-1:0][ISU_DEPTH-1:0] request_q,
  input logic [ISU_DEPTH-1:0]                       hit_by_reject,
  input logic [NUM_PORT_CLASSES-1:0]                first_hit,
  input logic [NUM_PORT_CLASSES-1:0][ISU_DEPTH-1:0] grant,
  input logic [NUM_PORT_CLASSES-1:0][ISU_DEPTH-1:0] grant_second,
  input select_t [NUM_PORT_CLASSES-1:0]             select
);

  default clocking cb @(posedge clk_i);
  endclocking
  // Assertions sample the reset synchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // REQUESTS
  for (genvar p = 0; p < NUM_PORT_CLASSES; p++) begin : g_port
    for (genvar e = 0; e < ISU_DEPTH; e++) begin : g_entry
      a_request_ready :
      assert property (request_q[p][e] |-> &ready_q[e])
      else $error("port %0d entry %0d requests with a source not ready", p, e);
      a_request_open :
      assert property (request_q[p][e] |-> valid_q[e] && !issued_q[e])
      else $error("port %0d entry %0d requests while empty or issued", p, e);
    end
  end

  // PICKS
  for (genvar p = 0; p < NUM_PORT_CLASSES; p++) begin : g_pick
    a_pick_clean :
    assert property (select[p].valid |-> !hit_by_reject[select[p].entry])
    else $error("port %0d issues an entry the reject reaches", p);
    a_second_other :
    assert property (first_hit[p] |-> (grant[p] & grant_second[p]) == '0)
    else $error("port %0d second pick is its rejected first pick", p);
    a_one_grant :
    assert property ($onehot0(grant[p]) && $onehot0(grant_second[p]))
    else $error("port %0d grants more than one entry", p);
  end

  a_one_port :
  assert property ((request_q[PORT_FX] & request_q[PORT_LS]) == '0
                                && (request_q[PORT_FX] & request_q[PORT_FP]) == '0
                                && (request_q[PORT_LS] & request_q[PORT_FP]) == '0)
  else $error("an entry requests more than one port");

endmodule

bind enc_isu_side enc_isu_side_chk u_chk (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .valid_q       (valid_q),
  .issued_q      (issued_q),
  .ready_q       (ready_q),
  .request_q     (request_q),
  .hit_by_reject (hit_by_reject),
  .first_hit     (first_hit),
  .grant         (grant),
  .grant_second  (grant_second),
  .select        (select)
);

// Assertions on the age matrix select, bound into enc_isu_age.
module enc_isu_age_chk
  import enc_pkg::*;
#(
  parameter int unsigned DEPTH = 20,
  parameter int unsigned PORTS = 3
) (
  input logic                        clk_i,
  input logic                        rst_ni,
  input logic [SLOTS-1:0][DEPTH-1:0] alloc_i,
  input logic [PORTS-1:0][DEPTH-1:0] request_i,
  input logic [PORTS-1:0][DEPTH-1:0] grant_o
);

  default clocking cb @(posedge clk_i);
  endclocking
  // Assertions sample the reset synchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // ALLOCATION ORDER
  // Each entry keeps the number of the group that wrote it and its slot, so
  // a lower number is older. The count never wraps in a simulation.
  logic [63:0]                                group_q;
  logic [DEPTH-1:0][63:0]                     order_q;
  logic [DEPTH-1:0]                           written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q   <= '0;
      order_q   <= '0;
      written_q <= '0;
    end else if (|alloc_i) begin
      group_q <= group_q + 64'd1;
      for (int k = 0; k < SLOTS; k++) begin
        for (int e = 0; e < DEPTH; e++) begin
          if (alloc_i[k][e]) begin
            order_q[e]   <= {group_q[61:0], 2'(k)};
            written_q[e] <= 1'b1;
          end
        end
      end
    end
  end

  // GRANTS
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    a_grant_one :
    assert property ($onehot0(grant_o[p]))
    else $error("port %0d grants more than one entry", p);
    a_grant_requested :
    assert property ((grant_o[p] & ~request_i[p]) == '0)
    else $error("port %0d grants an entry that does not request", p);
    a_grant_progress :
    assert property (|request_i[p] |-> |grant_o[p])
    else $error("port %0d grants nothing while entries request", p);
    for (genvar e = 0; e < DEPTH; e++) begin : g_entry
      for (genvar o = 0; o < DEPTH; o++) begin : g_other
        if (o != e) begin : g_pair
          a_grant_oldest :
          assert property (
            grant_o[p][e] && request_i[p][o] && written_q[e] && written_q[o]
            |-> order_q[e] < order_q[o])
          else $error("port %0d grants entry %0d over older entry %0d", p, e, o);
        end
      end
    end
  end

  for (genvar k = 0; k < SLOTS; k++) begin : g_slot
    a_alloc_one :
    assert property ($onehot0(alloc_i[k]))
    else $error("slot %0d writes more than one entry", k);
  end

endmodule

bind enc_isu_age enc_isu_age_chk #(
  .DEPTH (DEPTH),
  .PORTS (PORTS)
) u_chk (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .alloc_i   (alloc_i),
  .request_i (request_i),
  .grant_o   (grant_o)
);

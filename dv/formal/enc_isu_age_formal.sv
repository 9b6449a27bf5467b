// Formal harness of the age matrix select at a reduced size.
module enc_isu_age_formal
  import enc_pkg::*;
#(
  parameter int unsigned DEPTH = 6,
  parameter int unsigned PORTS = 2
) (
  input logic                        clk_i,
  input logic [SLOTS-1:0][DEPTH-1:0] alloc_i,
  input logic [PORTS-1:0][DEPTH-1:0] request_i
);

  logic [PORTS-1:0][DEPTH-1:0] grant;
  logic                        rst_n;
  logic                        started_q = 1'b0;

  // RESET
  // Reset is held in the first cycle, then released for good.
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end
  assign rst_n = started_q;

  enc_isu_age #(
    .DEPTH (DEPTH),
    .PORTS (PORTS)
  ) u_dut (
    .clk_i     (clk_i),
    .rst_ni    (rst_n),
    .alloc_i   (alloc_i),
    .request_i (request_i),
    .grant_o   (grant)
  );

  // ALLOCATION ORDER
  // A group number and a slot per entry. Allocation stops when the group
  // number is all ones, so it never wraps; the proof covers the first 31
  // groups of any run, however long.
  logic [4:0]                  group_q = '0;
  logic [DEPTH-1:0][6:0]       order_q = '0;
  logic [DEPTH-1:0]            written_q = '0;
  logic [DEPTH-1:0]            alloc_any;

  always_comb begin
    alloc_any = '0;
    for (int k = 0; k < SLOTS; k++) begin
      alloc_any = alloc_any | alloc_i[k];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_n && |alloc_any) begin
      group_q <= group_q + 5'd1;
      for (int k = 0; k < SLOTS; k++) begin
        for (int e = 0; e < DEPTH; e++) begin
          if (alloc_i[k][e]) begin
            order_q[e]   <= {group_q, 2'(k)};
            written_q[e] <= 1'b1;
          end
        end
      end
    end
  end

  // INPUTS
  // Each slot writes at most one entry, slots write different entries, and
  // only entries written in an earlier cycle request.
  always_comb begin
    if (!rst_n || &group_q) begin
      assume (alloc_any == '0);
    end
    if (!rst_n) begin
      assume (request_i == '0);
    end
    for (int k = 0; k < SLOTS; k++) begin
      assume ((alloc_i[k] & (alloc_i[k] - 1'b1)) == '0);
      for (int l = k + 1; l < SLOTS; l++) begin
        assume ((alloc_i[k] & alloc_i[l]) == '0);
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      assume ((request_i[p] & ~written_q) == '0);
      assume ((request_i[p] & alloc_any) == '0);
    end
  end

  // GRANTS
  always_comb begin
    if (rst_n) begin
      for (int p = 0; p < PORTS; p++) begin
        assert ((grant[p] & (grant[p] - 1'b1)) == '0);
        assert ((grant[p] & ~request_i[p]) == '0);
        assert (request_i[p] == '0 || grant[p] != '0);
        for (int e = 0; e < DEPTH; e++) begin
          for (int o = 0; o < DEPTH; o++) begin
            if (o != e && grant[p][e] && request_i[p][o]) begin
              assert (order_q[e] < order_q[o]);
            end
          end
        end
      end
    end
  end

endmodule

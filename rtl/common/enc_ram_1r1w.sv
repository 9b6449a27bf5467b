// 1R1W RAM wrapper: read data appears the cycle after the read; a read of
// the address written in the same cycle returns the old data.
module enc_ram_1r1w #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              re_i,
  input  logic [ADDR_W-1:0] raddr_i,
  output logic [WIDTH-1:0]  rdata_o,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] waddr_i,
  input  logic [WIDTH-1:0]  wdata_i
);

`ifdef SYNTHESIS
  // Arrays up to MACRO_MIN_BITS stay in flops
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH > MACRO_MIN_BITS) && ((DEPTH % 64 == 0) || (DEPTH == 32));
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    enc_ram_1r1w_tiles #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH)
    ) u_tiles (
      .clk_i   (clk_i),
      .re_i    (re_i),
      .raddr_i (raddr_i),
      .rdata_o (rdata_o),
      .we_i    (we_i),
      .waddr_i (waddr_i),
      .wdata_i (wdata_i)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] mem_q [DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    assign rdata_o = rdata_q;
  end

endmodule

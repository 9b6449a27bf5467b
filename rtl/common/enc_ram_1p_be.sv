// One-port RAM wrapper with a write enable per byte; read data appears the
// cycle after the access.
module enc_ram_1p_be #(
  parameter int unsigned DEPTH = 512,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned BYTES  = WIDTH / 8
) (
  input  logic              clk_i,
  input  logic              req_i,
  input  logic [BYTES-1:0]  we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [WIDTH-1:0]  wdata_i,
  output logic [WIDTH-1:0]  rdata_o
);

`ifdef SYNTHESIS
  // The whole array decides; each byte lane is then its own macro column,
  // because the macros have no write mask.
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH > MACRO_MIN_BITS);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    for (genvar lane = 0; lane < BYTES; lane++) begin : g_lane
      logic lane_req;
      assign lane_req = req_i && (we_i[lane] || we_i == '0);

      enc_ram_1p_tiles #(
        .DEPTH (DEPTH),
        .WIDTH (8)
      ) u_tiles (
        .clk_i   (clk_i),
        .req_i   (lane_req),
        .we_i    (we_i[lane]),
        .addr_i  (addr_i),
        .wdata_i (wdata_i[lane*8 +: 8]),
        .rdata_o (rdata_o[lane*8 +: 8])
      );
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem_q [DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i == '0) begin
          rdata_q <= mem_q[addr_i];
        end
        for (int unsigned b = 0; b < BYTES; b++) begin
          if (we_i[b]) begin
            mem_q[addr_i][b*8+:8] <= wdata_i[b*8+:8];
          end
        end
      end
    end

    assign rdata_o = rdata_q;
  end

endmodule

// 1R1W RAM built from ASAP7 register-file macros, tiled by rows and columns.
module enc_ram_1r1w_tiles #(
  parameter int unsigned DEPTH = 128,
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

  // MACRO SHAPE
  localparam int unsigned MACRO_DEPTH = (DEPTH % 128 == 0) ? 128 : (DEPTH % 64 == 0) ? 64 : 32;
  localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam int unsigned ROWS = DEPTH / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned MADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W = COLS * MACRO_WIDTH;

  logic [PAD_W-1:0]            wdata_pad;
  logic [ROWS-1:0][PAD_W-1:0]  rdata_row;
  logic [ROW_W-1:0]            rrow;
  logic [ROW_W-1:0]            wrow;
  logic [ROW_W-1:0]            rrow_q;

  assign wdata_pad = PAD_W'(wdata_i);

  if (ROWS > 1) begin : g_row_sel
    assign rrow = raddr_i[ADDR_W-1 -: ROW_W];
    assign wrow = waddr_i[ADDR_W-1 -: ROW_W];
  end else begin : g_row_one
    assign rrow = '0;
    assign wrow = '0;
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rrow_q <= rrow;
    end
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic row_re;
    logic row_we;
    assign row_re = re_i && (rrow == ROW_W'(row));
    assign row_we = we_i && (wrow == ROW_W'(row));

    for (genvar col = 0; col < COLS; col++) begin : g_col
      logic [MACRO_WIDTH-1:0] rd;
      assign rdata_row[row][col*MACRO_WIDTH+:MACRO_WIDTH] = rd;

      if (MACRO_DEPTH == 128) begin : g_128x64
        fakeregfile_128x64 u_macro (
          .rclk      (clk_i),
          .wclk      (clk_i),
          .ren_in    (row_re),
          .raddr_in  (raddr_i[MADDR_W-1:0]),
          .rdata_out (rd),
          .wen_in    (row_we),
          .waddr_in  (waddr_i[MADDR_W-1:0]),
          .wdata_in  (wdata_pad[col*MACRO_WIDTH +: MACRO_WIDTH]),
          .wmask_in  ({MACRO_WIDTH{1'b1}})
        );
      end else if (MACRO_DEPTH == 32) begin : g_32x46
        fakeregfile_32x46 u_macro (
          .rclk      (clk_i),
          .wclk      (clk_i),
          .ren_in    (row_re),
          .raddr_in  (raddr_i[MADDR_W-1:0]),
          .rdata_out (rd),
          .wen_in    (row_we),
          .waddr_in  (waddr_i[MADDR_W-1:0]),
          .wdata_in  (wdata_pad[col*MACRO_WIDTH +: MACRO_WIDTH]),
          .wmask_in  ({MACRO_WIDTH{1'b1}})
        );
      end else begin : g_64x64
        fakeregfile_64x64 u_macro (
          .rclk      (clk_i),
          .wclk      (clk_i),
          .ren_in    (row_re),
          .raddr_in  (raddr_i[MADDR_W-1:0]),
          .rdata_out (rd),
          .wen_in    (row_we),
          .waddr_in  (waddr_i[MADDR_W-1:0]),
          .wdata_in  (wdata_pad[col*MACRO_WIDTH +: MACRO_WIDTH]),
          .wmask_in  ({MACRO_WIDTH{1'b1}})
        );
      end
    end
  end

  if (ROWS > 1) begin : g_read_mux
    assign rdata_o = rdata_row[rrow_q][WIDTH-1:0];
  end else begin : g_read_one
    assign rdata_o = rdata_row[0][WIDTH-1:0];
  end

endmodule

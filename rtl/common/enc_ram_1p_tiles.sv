// One-port RAM built from ASAP7 single-port macros, tiled by rows and columns.
module enc_ram_1p_tiles #(
  parameter int unsigned DEPTH = 512,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              req_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [WIDTH-1:0]  wdata_i,
  output logic [WIDTH-1:0]  rdata_o
);

  // MACRO SHAPE
  // Wide arrays use 256-deep macros; narrow ones pick the family by depth.
  // Deeper arrays are split into rows of macros.
  localparam int unsigned MACRO_DEPTH =
      (WIDTH >= 64 && DEPTH % 256 == 0) ? 256 :
      (DEPTH % 2048 == 0) ? 2048 :
      (DEPTH % 512 == 0)  ? 512  :
      (DEPTH % 256 == 0)  ? 256  :
      (DEPTH % 128 == 0)  ? 128  : 64;
  localparam int unsigned MACRO_WIDTH =
      (MACRO_DEPTH == 2048) ? 39  :
      (MACRO_DEPTH == 512)  ? 8   :
      (MACRO_DEPTH == 256)  ? ((WIDTH > 64) ? 128 : 64) :
      (MACRO_DEPTH == 128)  ? 64  : 256;
  localparam int unsigned ROWS = DEPTH / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned MADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W = COLS * MACRO_WIDTH;

  logic [PAD_W-1:0]            wdata_pad;
  logic [ROWS-1:0][PAD_W-1:0]  rdata_row;
  logic [ROW_W-1:0]            row_sel;
  logic [ROW_W-1:0]            row_sel_q;

  assign wdata_pad = PAD_W'(wdata_i);

  if (ROWS > 1) begin : g_row_sel
    assign row_sel = addr_i[ADDR_W-1-:ROW_W];
  end else begin : g_row_one
    assign row_sel = '0;
  end

  // Read data follows the row of the last read
  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      row_sel_q <= row_sel;
    end
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic row_ce;
    assign row_ce = req_i && (row_sel == ROW_W'(row));

    for (genvar col = 0; col < COLS; col++) begin : g_col
      logic [MACRO_WIDTH-1:0] wd;
      logic [MACRO_WIDTH-1:0] rd;
      logic [MADDR_W-1:0]     addr;

      assign wd   = wdata_pad[col*MACRO_WIDTH +: MACRO_WIDTH];
      assign addr = addr_i[MADDR_W-1:0];
      assign rdata_row[row][col*MACRO_WIDTH +: MACRO_WIDTH] = rd;

      if (MACRO_DEPTH == 2048) begin : g_2048x39
        fakeram7_2048x39 u_macro (
          .clk     (clk_i),
          .ce_in   (row_ce),
          .we_in   (we_i),
          .addr_in (addr),
          .wd_in   (wd),
          .rd_out  (rd)
        );
      end else if (MACRO_DEPTH == 512) begin : g_512x8
        fakeram_512x8 u_macro (
          .clk     (clk_i),
          .ce_in   (row_ce),
          .we_in   (we_i),
          .addr_in (addr),
          .wd_in   (wd),
          .rd_out  (rd)
        );
      end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 128) begin : g_256x128
        fakeram_256x128 u_macro (
          .clk     (clk_i),
          .ce_in   (row_ce),
          .we_in   (we_i),
          .addr_in (addr),
          .wd_in   (wd),
          .rd_out  (rd)
        );
      end else if (MACRO_DEPTH == 256) begin : g_256x64
        fakeram_256x64 u_macro (
          .clk     (clk_i),
          .ce_in   (row_ce),
          .we_in   (we_i),
          .addr_in (addr),
          .wd_in   (wd),
          .rd_out  (rd)
        );
      end else if (MACRO_DEPTH == 128) begin : g_128x64
        fakeram7_128x64 u_macro (
          .clk     (clk_i),
          .ce_in   (row_ce),
          .we_in   (we_i),
          .addr_in (addr),
          .wd_in   (wd),
          .rd_out  (rd)
        );
      end else begin : g_64x256
        fakeram7_64x256 u_macro (
          .clk     (clk_i),
          .ce_in   (row_ce),
          .we_in   (we_i),
          .addr_in (addr),
          .wd_in   (wd),
          .rd_out  (rd)
        );
      end
    end
  end

  if (ROWS > 1) begin : g_read_mux
    assign rdata_o = rdata_row[row_sel_q][WIDTH-1:0];
  end else begin : g_read_one
    assign rdata_o = rdata_row[0][WIDTH-1:0];
  end

endmodule

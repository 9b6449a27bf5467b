// I-cache tag and data arrays, one macro group per way.
module enc_ifu_array
  import enc_pkg::*;
  import enc_ifu_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         read_i,
  input  ic_row_t                      read_row_i,
  input  logic                         tag_write_i,
  input  ic_tag_write_t                tag_write_data_i,
  input  logic                         data_write_i,
  input  ic_data_write_t               data_write_data_i,
  output ic_tag_t        [IC_WAYS-1:0] tag_o,
  output chunk_data_t    [IC_WAYS-1:0] data_o
);

  // A write to one way leaves the other ways free, but the fetch read needs
  // every way, so the control never asks for both in one cycle
  for (genvar way = 0; way < IC_WAYS; way++) begin : g_way
    logic                       tag_req;
    logic                       tag_we;
    ic_set_t                    tag_addr;
    logic    [IC_TAG_ROW_W-1:0] tag_rdata;
    logic                       data_req;
    logic                       data_we;
    ic_row_t                    data_addr;

    assign tag_we = tag_write_i && tag_write_data_i.way[way];
    assign tag_req = read_i || tag_we;
    assign tag_addr = tag_we ? tag_write_data_i.set : read_row_i[IC_ROW_W-1:LINE_CHUNK_W];

    assign data_we = data_write_i && data_write_data_i.way[way];
    assign data_req = read_i || data_we;
    assign data_addr = data_we ? data_write_data_i.row : read_row_i;

    enc_ram_1p #(
      .DEPTH(IC_SETS),
      .WIDTH(IC_TAG_ROW_W)
    ) u_tag (
      .clk_i  (clk_i),
      .req_i  (tag_req),
      .we_i   (tag_we),
      .addr_i (tag_addr),
      .wdata_i(tag_write_data_i.value),
      .rdata_o(tag_rdata)
    );

    enc_ram_1p #(
      .DEPTH(IC_DATA_DEPTH),
      .WIDTH(FETCH_BYTES * 8)
    ) u_data (
      .clk_i  (clk_i),
      .req_i  (data_req),
      .we_i   (data_we),
      .addr_i (data_addr),
      .wdata_i(data_write_data_i.value),
      .rdata_o(data_o[way])
    );

    assign tag_o[way] = ic_tag_t'(tag_rdata);
  end

endmodule

// Data array of the data cache: eight doubleword banks with byte writes.
module enc_dcu_data
  import enc_pkg::*;
  import enc_dcu_pkg::*;
(
  input  logic                                   clk_i,
  input  logic [DC_BANKS-1:0]                    bank_req_i,
  input  logic [DC_BANKS-1:0]                    bank_we_i,
  input  logic [DC_BANKS-1:0][ROW_W-1:0]         bank_row_i,
  input  logic [DC_BANKS-1:0][DW_BYTES-1:0]      bank_mask_i,
  input  logic [DC_BANKS-1:0][XLEN-1:0]          bank_wdata_i,
  output logic [DC_BANKS-1:0][XLEN-1:0]          bank_rdata_o
);

  // The macros have no write mask, so the wrapper builds each byte lane as
  // its own column and leaves masked-off lanes disabled on a write.
  for (genvar bank = 0; bank < DC_BANKS; bank++) begin : g_bank
    logic [DW_BYTES-1:0] byte_we;

    assign byte_we = bank_we_i[bank] ? bank_mask_i[bank] : '0;

    enc_ram_1p_be #(
      .DEPTH (DC_ROWS),
      .WIDTH (XLEN)
    ) u_ram (
      .clk_i   (clk_i),
      .req_i   (bank_req_i[bank] && (!bank_we_i[bank] || bank_mask_i[bank] != '0)),
      .we_i    (byte_we),
      .addr_i  (bank_row_i[bank]),
      .wdata_i (bank_wdata_i[bank]),
      .rdata_o (bank_rdata_o[bank])
    );
  end

endmodule

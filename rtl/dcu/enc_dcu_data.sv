// Data array of the data cache: eight doubleword banks of byte-wide macros.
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

  // The macros have no write mask, so each byte lane is its own array and a
  // masked-off lane is simply not enabled on a write.
  for (genvar bank = 0; bank < DC_BANKS; bank++) begin : g_bank
    for (genvar lane = 0; lane < DW_BYTES; lane++) begin : g_lane
      logic lane_req;

      assign lane_req = bank_req_i[bank]
                        && (!bank_we_i[bank] || bank_mask_i[bank][lane]);

      enc_ram_1p #(
        .DEPTH (DC_ROWS),
        .WIDTH (8)
      ) u_ram (
        .clk_i   (clk_i),
        .req_i   (lane_req),
        .we_i    (bank_we_i[bank]),
        .addr_i  (bank_row_i[bank]),
        .wdata_i (bank_wdata_i[bank][lane*8 +: 8]),
        .rdata_o (bank_rdata_o[bank][lane*8 +: 8])
      );
    end
  end

endmodule

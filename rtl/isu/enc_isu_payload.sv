// Micro-op payload of every group in flight, one copy per issue port.
module enc_isu_payload
  import enc_pkg::*;
  import enc_isu_pkg::*;
(
  input  logic                        clk_i,
  input  logic                        write_valid_i,
  input  logic [GCT_IDX_W-1:0]        write_index_i,
  input  isu_payload_t [SLOTS-1:0]    write_payload_i,
  input  logic                        read_valid_i,
  input  logic [GCT_IDX_W-1:0]        read_index_i,
  input  logic [SLOT_W-1:0]           read_slot_rf_i,
  output isu_payload_t                payload_rf_o
);

  localparam int unsigned ROWS = 2 ** GCT_IDX_W;
  localparam int unsigned ROW_W = SLOTS * $bits(isu_payload_t);

  isu_payload_t [SLOTS-1:0] row_rf;

  // One row a group, written at rename and read in the select cycle
  enc_ram_1r1w #(
    .DEPTH (ROWS),
    .WIDTH (ROW_W)
  ) u_ram (
    .clk_i   (clk_i),
    .re_i    (read_valid_i),
    .raddr_i (read_index_i),
    .rdata_o (row_rf),
    .we_i    (write_valid_i),
    .waddr_i (write_index_i),
    .wdata_i (write_payload_i)
  );

  // SLOT SELECT
  always_comb begin
    unique case (read_slot_rf_i)
      2'd1:    payload_rf_o = row_rf[1];
      2'd2:    payload_rf_o = row_rf[2];
      default: payload_rf_o = row_rf[0];
    endcase
  end

endmodule

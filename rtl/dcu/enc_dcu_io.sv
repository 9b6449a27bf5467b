// Uncached I/O accesses of the data cache, one at a time.
module enc_dcu_io
  import enc_pkg::*;
  import enc_dcu_pkg::*;
(
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  logic                               walk_done_i,

  // LSU
  input  io_req_t                            req_i,
  output logic                               ready_o,
  output io_resp_t                           resp_o,

  // Towards AR and AW/W
  output logic                               read_o,
  output logic                               write_o,
  output paddr_t                             addr_o,
  output logic [2:0]                         size_o,
  output logic [AXI_DATA_W-1:0]              wdata_o,
  output logic [AXI_STRB_W-1:0]              wstrb_o,

  // Responses on ID 8
  input  logic                               r_valid_i,
  input  logic                               r_err_i,
  input  logic [AXI_DATA_W-1:0]              r_data_i,
  input  logic                               b_valid_i,
  input  logic                               b_err_i
);

  // ==========================================================================
  // REQUEST
  // ==========================================================================
  // Write data and read results are right-aligned in the doubleword.
  logic       busy_q;
  logic       write_q;
  paddr_t     addr_q;
  mem_size_e  size_q;
  xlen_t      data_q;
  logic       done;

  assign ready_o = walk_done_i && !busy_q && req_i.valid;
  assign done    = (r_valid_i && !write_q) || (b_valid_i && write_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      write_q <= 1'b0;
      addr_q  <= '0;
      size_q  <= SIZE_B;
      data_q  <= '0;
    end else if (ready_o) begin
      busy_q  <= 1'b1;
      write_q <= req_i.write;
      addr_q  <= req_i.paddr;
      size_q  <= req_i.size;
      data_q  <= req_i.data;
    end else if (done) begin
      busy_q <= 1'b0;
    end
  end

  assign read_o  = busy_q && !write_q;
  assign write_o = busy_q && write_q;
  assign addr_o  = addr_q;
  assign size_o  = {1'b0, size_q};

  // ==========================================================================
  // BYTE LANES
  // ==========================================================================
  always_comb begin
    logic [AXI_STRB_W-1:0] size_mask;
    unique case (size_q)
      SIZE_B:  size_mask = AXI_STRB_W'(8'h01);
      SIZE_H:  size_mask = AXI_STRB_W'(8'h03);
      SIZE_W:  size_mask = AXI_STRB_W'(8'h0f);
      default: size_mask = AXI_STRB_W'(8'hff);
    endcase
    wstrb_o = size_mask << addr_q[3:0];
    wdata_o = AXI_DATA_W'(data_q) << {addr_q[3:0], 3'b000};
  end

  // ==========================================================================
  // RESPONSE
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_o <= '0;
    end else begin
      resp_o.valid <= done;
      resp_o.data  <= write_q ? '0 : (r_data_i[addr_q[3]*XLEN +: XLEN] >> {addr_q[2:0], 3'b000});
      resp_o.err   <= write_q ? b_err_i : r_err_i;
    end
  end

endmodule

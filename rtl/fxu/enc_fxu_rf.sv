// Integer register file in flops, with its write ports bypassed into the reads.
module enc_fxu_rf
  import enc_pkg::*;
  import enc_fxu_pkg::*;
(
  input  logic                           clk_i,

  // WRITE PORTS
  input  logic  [NUM_INT_WR-1:0]         write_valid_i,
  input  preg_t [NUM_INT_WR-1:0]         write_preg_i,
  input  xlen_t [NUM_INT_WR-1:0]         write_data_i,

  // READ PORTS
  input  logic  [NUM_INT_RD-1:0]         read_enable_i,
  input  preg_t [NUM_INT_RD-1:0]         read_preg_i,
  output xlen_t [NUM_INT_RD-1:0]         read_data_o
);

  xlen_t prf_q[NUM_PREG_INT];

  // ==========================================================================
  // STORAGE
  // ==========================================================================
  // One process per register keeps the file in flops with a write decode
  // per entry, rather than a memory that synthesis would refuse. At most one
  // port writes a register in a cycle (the checker asserts it), so the write
  // data is an AND-OR of the ports rather than a priority chain.
  assign prf_q[0] = '0;

  for (genvar i = 1; i < NUM_PREG_INT; i++) begin : g_prf
    logic [NUM_INT_WR-1:0] write_hit;
    xlen_t write_value;

    always_comb begin
      write_value = '0;
      for (int w = 0; w < NUM_INT_WR; w++) begin
        write_hit[w] = write_valid_i[w] && (write_preg_i[w] == preg_t'(i));
        write_value  = write_value | ({XLEN{write_hit[w]}} & write_data_i[w]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (|write_hit) begin
        prf_q[i] <= write_value;
      end
    end
  end

  // ==========================================================================
  // READ WITH BYPASS
  // ==========================================================================
  // The write ports bypass the file as an AND-OR for the same reason as the
  // write data above
  always_comb begin
    for (int r = 0; r < NUM_INT_RD; r++) begin
      automatic logic  written = 1'b0;
      automatic xlen_t written_data = '0;
      for (int w = 0; w < NUM_INT_WR; w++) begin
        automatic logic hit = write_valid_i[w] && (write_preg_i[w] == read_preg_i[r]);
        written      = written || hit;
        written_data = written_data | ({XLEN{hit}} & write_data_i[w]);
      end
      // Tags past the last register never occur. Zero there keeps the netlist defined.
      read_data_o[r] = (32'(read_preg_i[r]) < NUM_PREG_INT) ? prf_q[read_preg_i[r]] : '0;
      if (written) begin
        read_data_o[r] = written_data;
      end
      if (!read_enable_i[r] || (read_preg_i[r] == '0)) begin
        read_data_o[r] = '0;
      end
    end
  end

endmodule

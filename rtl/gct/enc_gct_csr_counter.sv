// Cycle and retired-instruction counters of the CSR file with their inhibit bits.
module enc_gct_csr_counter
  import enc_pkg::*;
(
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic [SLOT_W-1:0]   retire_count_i,

  // CSR WRITE
  input  logic                write_valid_i,   // one cycle after the op's EX
  input  logic [11:0]         write_addr_i,
  input  xlen_t               write_data_i,

  // READ VIEWS
  output logic [63:0]         mcycle_o,
  output logic [63:0]         minstret_o,
  output logic                inhibit_cycle_o,
  output logic                inhibit_instret_o
);

  // ==========================================================================
  // REGISTERS
  // ==========================================================================
  logic [63:0]       mcycle_q;
  logic [63:0]       minstret_q;
  logic              instret_written_q;
  logic              inhibit_cycle_q;
  logic              inhibit_instret_q;
  logic [63:0]       mcycle_next;
  logic [63:0]       minstret_next;
  logic [SLOT_W-1:0] retire_q;
  logic [SLOT_W-1:0] retire_step;

  // ==========================================================================
  // INCREMENT
  // ==========================================================================
  // Each 64-bit counter adds in two halves, with the upper half incremented
  // in parallel and selected by the lower carry, to keep the add short.
  function automatic logic [63:0] count_up(logic [63:0] value, logic [SLOT_W-1:0] step);
    logic [32:0] low;
    logic [31:0] high_plus_one;
    low           = {1'b0, value[31:0]} + 33'(step);
    high_plus_one = value[63:32] + 32'd1;
    return {low[32] ? high_plus_one : value[63:32], low[31:0]};
  endfunction

  // Completions are counted one cycle late, to keep the completion decision
  // off the counter's add. A CSR op reads minstret no earlier than three
  // cycles after the group before it completed, so no read misses a count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_q <= '0;
    end else begin
      retire_q <= retire_count_i;
    end
  end

  // The instruction that wrote minstret does not count itself
  assign retire_step   = retire_q - SLOT_W'(instret_written_q);
  assign mcycle_next   = count_up(mcycle_q, SLOT_W'(1));
  assign minstret_next = count_up(minstret_q, retire_step);

  // ==========================================================================
  // STATE UPDATE
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inhibit_cycle_q   <= 1'b0;
      inhibit_instret_q <= 1'b0;
      mcycle_q          <= '0;
      minstret_q        <= '0;
      instret_written_q <= 1'b0;
    end else begin
      // A CSR write replaces the increment
      if (!inhibit_cycle_q) begin
        mcycle_q <= mcycle_next;
      end
      if (retire_q != '0) begin
        instret_written_q <= 1'b0;
        if (!inhibit_instret_q) begin
          minstret_q <= minstret_next;
        end
      end

      if (write_valid_i) begin
        case (write_addr_i)
          CSR_MCOUNTINHIBIT: begin
            inhibit_cycle_q   <= write_data_i[0];
            inhibit_instret_q <= write_data_i[2];
          end
          CSR_MCYCLE:        mcycle_q <= write_data_i;
          CSR_MINSTRET: begin
            minstret_q        <= write_data_i;
            instret_written_q <= 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

  assign mcycle_o          = mcycle_q;
  assign minstret_o        = minstret_q;
  assign inhibit_cycle_o   = inhibit_cycle_q;
  assign inhibit_instret_o = inhibit_instret_q;

endmodule

// Physical register ready table with load shadows, read when entries are written.
module enc_isu_ready
  import enc_pkg::*;
  import enc_isu_pkg::*;
#(
  parameter int unsigned NUM_REGS = NUM_PREG_INT,
  parameter bit          IS_FP    = 1'b0,
  parameter int unsigned READS    = SLOTS * NUM_SRC
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          flush_i,
  input  wake_bus_t [NUM_BUSES-1:0]     wake_i,
  input  shadow_t                       reject_i,
  input  shadow_t                       confirm_i,
  input  logic      [SLOTS-1:0]         clear_valid_i,
  input  preg_t     [SLOTS-1:0]         clear_preg_i,
  input  preg_t     [READS-1:0]         read_preg_i,
  output logic      [READS-1:0]         read_ready_o,
  output shadow_t   [READS-1:0]         read_shadow_o
);

  localparam int unsigned INDEX_W = $clog2(NUM_REGS);

  logic    [NUM_REGS-1:0] ready_q;
  shadow_t [NUM_REGS-1:0] shadow_q;
  logic    [NUM_REGS-1:0] ready_next;
  shadow_t [NUM_REGS-1:0] shadow_next;

  // ==========================================================================
  // UPDATE
  // ==========================================================================
  always_comb begin
    for (int r = 0; r < NUM_REGS; r++) begin
      logic    match;
      shadow_t wake_shadow;
      match       = 1'b0;
      wake_shadow = '0;
      for (int b = 0; b < NUM_BUSES; b++) begin
        if (wake_i[b].valid && (wake_i[b].is_fp == IS_FP) && (wake_i[b].preg == PREG_W'(r))) begin
          match       = 1'b1;
          wake_shadow = wake_shadow | wake_i[b].shadow;
        end
      end
      if (match) begin
        ready_next[r]  = 1'b1;
        shadow_next[r] = wake_shadow;
      end else if (|(shadow_q[r] & reject_i)) begin
        ready_next[r]  = 1'b0;
        shadow_next[r] = '0;
      end else begin
        ready_next[r]  = ready_q[r];
        shadow_next[r] = shadow_q[r] & ~confirm_i;
      end
    end
  end

  // A group's own destinations are cleared after the read, so the caller
  // resolves dependences inside the group.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q  <= '1;
      shadow_q <= '0;
    end else if (flush_i) begin
      ready_q  <= '1;
      shadow_q <= '0;
    end else begin
      ready_q  <= ready_next;
      shadow_q <= shadow_next;
      for (int k = 0; k < SLOTS; k++) begin
        if (clear_valid_i[k]) begin
          ready_q[INDEX_W'(clear_preg_i[k])]  <= 1'b0;
          shadow_q[INDEX_W'(clear_preg_i[k])] <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // READ
  // ==========================================================================
  always_comb begin
    for (int i = 0; i < READS; i++) begin
      read_ready_o[i]  = 1'b0;
      read_shadow_o[i] = '0;
      if (32'(read_preg_i[i]) < NUM_REGS) begin
        read_ready_o[i]  = ready_next[INDEX_W'(read_preg_i[i])];
        read_shadow_o[i] = shadow_next[INDEX_W'(read_preg_i[i])];
      end
    end
  end

endmodule

// Finish queue for FX0 ops without a destination that meet a product or quotient in WB.
module enc_fxu_finish_queue
  import enc_pkg::*;
  import enc_fxu_pkg::*;
#(
  parameter int unsigned DEPTH = 4
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  fxu_result_t                    push_i,
  input  logic                           flush_i,
  input  redirect_t                      redirect_i,
  input  logic        [NUM_FX_PIPES-1:0] port_free_i,
  output fxu_result_t [NUM_FX_PIPES-1:0] pop_o,
  output logic                           full_o
);

  fxu_result_t [DEPTH-1:0] entry_q;
  fxu_result_t [DEPTH-1:0] entry_d;
  logic        [DEPTH-1:0] live;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      live[i] = entry_q[i].valid && !flush_i &&
          !uop_younger(entry_q[i].gct, entry_q[i].slot, redirect_i);
    end
  end

  assign full_o = &live;

  // ==========================================================================
  // DRAIN
  // ==========================================================================
  // Each free finish port takes the lowest live entry not taken by the
  // other port. Finish order does not matter to the GCT.
  always_comb begin
    logic [DEPTH-1:0] remaining;
    logic             placed;
    remaining = live;
    placed    = 1'b0;
    entry_d   = entry_q;
    pop_o     = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (!live[i]) begin
        entry_d[i].valid = 1'b0;
      end
    end
    for (int p = 0; p < NUM_FX_PIPES; p++) begin
      logic taken;
      taken = 1'b0;
      for (int i = 0; i < DEPTH; i++) begin
        if (port_free_i[p] && !taken && remaining[i]) begin
          pop_o[p]         = entry_q[i];
          entry_d[i].valid = 1'b0;
          remaining[i]     = 1'b0;
          taken            = 1'b1;
        end
      end
    end

    // FILL
    if (push_i.valid) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (!placed && !live[i]) begin
          entry_d[i] = push_i;
          placed     = 1'b1;
        end
      end
    end
  end

  // Only the valid bits are reset. An entry's other fields are read only
  // while it is valid, and they are written whenever it is.
  logic        [DEPTH-1:0] valid_q;
  // verilator lint_off UNUSEDSIGNAL
  // The valid bit of the payload copy is not read
  fxu_result_t [DEPTH-1:0] payload_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        valid_q[i] <= entry_d[i].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (entry_d[i].valid) begin
        payload_q[i] <= entry_d[i];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      entry_q[i]       = payload_q[i];
      entry_q[i].valid = valid_q[i];
    end
  end

endmodule

// I-cache tag walk after reset and FENCE.I, with the fetch start flag.
module enc_ifu_fence
  import enc_pkg::*;
  import enc_ifu_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         restart_i,
  input  logic         fence_i_i,
  input  logic         sq_empty_i,
  input  logic         miss_idle_i,
  output logic         started_o,
  output logic         walk_active_o,
  output ic_set_t      walk_set_o,
  output fence_state_e fence_state_o,
  output logic         fence_done_o
);

  logic         started_q;
  logic         walk_active_q;
  ic_set_t      walk_set_q;
  fence_state_e fence_state_q;
  logic         fence_done_q;

  assign started_o     = started_q;
  assign walk_active_o = walk_active_q;
  assign walk_set_o    = walk_set_q;
  assign fence_state_o = fence_state_q;
  assign fence_done_o  = fence_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b1;
      walk_set_q    <= '0;
      fence_state_q <= FENCE_IDLE;
      fence_done_q  <= 1'b0;
      started_q     <= 1'b0;
    end else begin
      fence_done_q <= 1'b0;
      if (restart_i) begin
        started_q <= 1'b1;
      end
      if (walk_active_q) begin
        walk_set_q <= walk_set_q + 1'b1;
        if (walk_set_q == ic_set_t'(IC_SETS - 1)) begin
          walk_active_q <= 1'b0;
        end
      end

      // Fills started before the fence must land before the invalidation
      unique case (fence_state_q)
        FENCE_IDLE: begin
          if (fence_i_i && started_q) begin
            fence_state_q <= FENCE_DRAIN;
          end
        end
        FENCE_DRAIN: begin
          if (sq_empty_i && miss_idle_i) begin
            fence_state_q <= FENCE_WALK;
            walk_active_q <= 1'b1;
            walk_set_q    <= '0;
          end
        end
        FENCE_WALK: begin
          if (walk_active_q && (walk_set_q == ic_set_t'(IC_SETS - 1))) begin
            fence_state_q <= FENCE_RELEASE;
            fence_done_q  <= 1'b1;
          end
        end
        FENCE_RELEASE: begin
          if (!fence_i_i) begin
            fence_state_q <= FENCE_IDLE;
          end
        end
        default: begin
          fence_state_q <= FENCE_IDLE;
        end
      endcase
    end
  end

endmodule

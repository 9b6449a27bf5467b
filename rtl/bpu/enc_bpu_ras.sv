// Return stack: a linked stack of return addresses with pointer checkpoints.
module enc_bpu_ras
  import enc_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  output vaddr_t                 top_addr_o,
  output logic   [RAS_PTR_W-1:0] top_o,
  output logic   [RAS_PTR_W-1:0] alloc_o,
  input  logic                   push_i,
  input  logic                   pop_i,
  input  vaddr_t                 push_addr_i,
  input  logic                   repair_i,
  input  logic   [RAS_PTR_W-1:0] repair_top_i,
  input  logic   [RAS_PTR_W-1:0] repair_alloc_i,
  input  vaddr_t                 repair_addr_i
);

  // ==========================================================================
  // STATE
  // ==========================================================================
  typedef struct packed {
    vaddr_t               addr;
    logic [RAS_PTR_W-1:0] prev;
  } ras_entry_t;

  ras_entry_t [RAS_DEPTH-1:0] entry_q;
  logic       [RAS_PTR_W-1:0] top_q;
  logic       [RAS_PTR_W-1:0] alloc_q;

  assign top_addr_o = entry_q[top_q].addr;
  assign top_o      = top_q;
  assign alloc_o    = alloc_q;

  // ==========================================================================
  // UPDATE
  // ==========================================================================
  // A repair restores the pointers and the top address first, and the
  // redirecting branch's own push or pop applies on top of that.
  logic [RAS_PTR_W-1:0] base_top;
  logic [RAS_PTR_W-1:0] base_alloc;
  logic [RAS_PTR_W-1:0] base_prev;

  assign base_top   = repair_i ? repair_top_i : top_q;
  assign base_alloc = repair_i ? repair_alloc_i : alloc_q;
  assign base_prev  = entry_q[base_top].prev;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      top_q   <= '0;
      alloc_q <= '0;
    end else begin
      if (repair_i) begin
        entry_q[repair_top_i].addr <= repair_addr_i;
      end

      if (push_i) begin
        entry_q[base_alloc].addr <= push_addr_i;
        entry_q[base_alloc].prev <= base_top;
        top_q                    <= base_alloc;
        alloc_q                  <= base_alloc + 1'b1;
      end else if (pop_i) begin
        top_q   <= base_prev;
        alloc_q <= base_alloc;
      end else begin
        top_q   <= base_top;
        alloc_q <= base_alloc;
      end
    end
  end

endmodule

// Free list of one register type as a circular FIFO with an architected head.
module enc_map_freelist
  import enc_pkg::*;
#(
  parameter int unsigned CAPACITY   = 64,
  parameter int unsigned PREG_BITS  = 7,
  parameter int unsigned FIRST_FREE = 32,
  localparam int unsigned INDEX_W   = $clog2(CAPACITY),
  localparam int unsigned PTR_W     = INDEX_W + 1
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,

  // SPECULATIVE HEAD
  input  logic                              restore_i,      // snapshot head valid this cycle
  input  logic [PTR_W-1:0]                  restore_head_i,
  input  logic                              flush_i,        // head returns to the architected head
  input  logic [SLOT_W-1:0]                 pop_count_i,
  output logic [PTR_W-1:0]                  head_o,         // head in use this cycle
  output logic [SLOTS-1:0][PREG_BITS-1:0]   pop_preg_o,

  // COMPLETION
  input  logic [SLOT_W-1:0]                 push_count_i,
  input  logic [SLOTS-1:0][PREG_BITS-1:0]   push_preg_i,

  output logic [PTR_W-1:0]                  free_count_o
);

  // ==========================================================================
  // STATE
  // ==========================================================================
  logic [PREG_BITS-1:0] entry_q [CAPACITY];
  logic [PTR_W-1:0]     head_q;
  logic [PTR_W-1:0]     arch_head_q;
  logic [PTR_W-1:0]     free_q;

  logic [PTR_W-1:0]     head_now;
  logic [PTR_W-1:0]     head_d;
  logic [PTR_W-1:0]     arch_head_d;
  logic [PTR_W-1:0]     free_base;
  logic [PTR_W-1:0]     free_d;

  // ==========================================================================
  // HEAD AND READ PORTS
  // ==========================================================================
  assign head_now = restore_i ? restore_head_i : head_q;
  assign head_o   = head_now;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      pop_preg_o[k] = entry_q[INDEX_W'(head_now[INDEX_W-1:0]+INDEX_W'(k))];
    end
  end

  // The tail always sits CAPACITY entries above the architected head, because
  // every completed destination pushes exactly one replaced register.
  assign arch_head_d = arch_head_q + PTR_W'(push_count_i);
  assign head_d      = flush_i ? arch_head_d : head_now + PTR_W'(pop_count_i);

  // Free count from the registered pointers first, so the late pop and push
  // counts only pass one small add
  assign free_base   = PTR_W'(CAPACITY) - (head_now - arch_head_q);
  assign free_d      = flush_i ? PTR_W'(CAPACITY)
                     : free_base - PTR_W'(pop_count_i) + PTR_W'(push_count_i);

  // ==========================================================================
  // REGISTERS
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q      <= '0;
      arch_head_q <= '0;
      free_q      <= PTR_W'(CAPACITY);
    end else begin
      head_q      <= head_d;
      arch_head_q <= arch_head_d;
      free_q      <= free_d;
    end
  end

  // Entries are control state: at reset they hold the free registers in order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < CAPACITY; i++) begin
        entry_q[i] <= PREG_BITS'(FIRST_FREE + i);
      end
    end else begin
      for (int k = 0; k < SLOTS; k++) begin
        if (SLOT_W'(k) < push_count_i) begin
          entry_q[INDEX_W'(arch_head_q[INDEX_W-1:0]+INDEX_W'(k))] <= push_preg_i[k];
        end
      end
    end
  end

  assign free_count_o = free_q;

endmodule

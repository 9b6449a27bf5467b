// Instruction prefetch: probe the I-cache tags for a hinted line and fill a miss ahead of fetch.
module enc_ifu_prefetch
  import enc_pkg::*;
  import enc_ifu_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  prefetch_t                  hint_i,
    input  logic                       restart_i,
    input  logic                       slot_free_i,
    input  logic                       fence_idle_i,
    input  ic_tag_t     [ IC_WAYS-1:0] tag_i,
    input  miss_state_e [NUM_MISS-1:0] miss_state_i,
    input  logic                       demand_alloc_i,
    output logic                       probe_o,
    output ic_row_t                    probe_row_o,
    output logic                       alloc_o,
    output line_t                      alloc_line_o,
    output logic        [IC_WAY_W-1:0] alloc_way_o
);

  // ==========================================================================
  // HINT
  // ==========================================================================
  // The newest hint replaces an older one that has not been probed. I/O space
  // and addresses above the physical range are never prefetched.
  logic   hint_take;
  logic   pending_q;
  line_t  pending_line_q;
  vaddr_t hint_addr;

  assign hint_addr = hint_i.addr;
  assign hint_take = hint_i.valid && (hint_addr[VADDR_W-1:PADDR_W] == '0)
                     && (hint_addr[PADDR_W-1:0] >= IO_LIMIT);

  assign probe_o = pending_q && slot_free_i && fence_idle_i && !restart_i;
  assign probe_row_o = {ic_set_of(pending_line_q), LINE_CHUNK_W'(0)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else if (restart_i) begin
      pending_q <= 1'b0;
    end else if (hint_take) begin
      pending_q <= 1'b1;
    end else if (probe_o) begin
      pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hint_take) begin
      pending_line_q <= hint_addr[PADDR_W-1:LINE_OFF_W];
    end
  end

  // ==========================================================================
  // TAG COMPARE AND ALLOCATION
  // ==========================================================================
  logic                 check_q;
  line_t                check_line_q;
  logic                 hit;
  logic                 both_idle;
  logic  [IC_WAY_W-1:0] victim_q;
  logic  [IC_WAY_W-1:0] victim;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= 1'b0;
    end else begin
      check_q <= probe_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (probe_o) begin
      check_line_q <= pending_line_q;
    end
  end

  always_comb begin
    hit    = 1'b0;
    victim = victim_q;
    for (int way = IC_WAYS - 1; way >= 0; way--) begin
      if (tag_i[way].valid && (tag_i[way].tag == ic_tag_of(check_line_q))) begin
        hit = 1'b1;
      end
      if (!tag_i[way].valid) begin
        victim = IC_WAY_W'(way);
      end
    end
  end

  // A prefetch only starts while both miss buffers are idle, so the other
  // one is always left for a demand miss, and it yields to a demand miss
  // allocated in the same cycle
  assign both_idle = (miss_state_i[0] == MISS_IDLE) && (miss_state_i[1] == MISS_IDLE);
  assign alloc_o = check_q && !hit && both_idle && !demand_alloc_i && fence_idle_i && !restart_i;
  assign alloc_line_o = check_line_q;
  assign alloc_way_o = victim;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_q <= '0;
    end else if (alloc_o) begin
      victim_q <= victim_q + 1'b1;
    end
  end

endmodule

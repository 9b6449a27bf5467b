// PTE reads of the table walkers, run as cached loads through LS1.
module enc_lsu_walk
  import enc_pkg::*;
  import enc_lsu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // MMU
  input  walk_req_t  mmu_lsu_walk_req_i,
  output logic       lsu_mmu_walk_ready_o,
  output walk_resp_t lsu_mmu_walk_resp_o,

  // PIPE SLOT, CLAIMED A CYCLE BEFORE IS
  output logic                               claim_o,
  output logic                               is_o,
  output ls_op_t                             op_o,
  output vaddr_t                             vaddr_o,
  output logic          [SETPRED_HASH_W-1:0] hash_o,
  output way_hint_t                          way_o,
  input  walk_outcome_t [  NUM_LS_PIPES-1:0] outcome_i,
  // verilator lint_off UNUSEDSIGNAL
  // Only fills that complete an MSHR matter here
  input  line_event_t                        dcu_event_i
  // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned NUM_READS = 2;  // one per walker

  typedef enum logic [2:0] {
    READ_EMPTY,
    READ_READY,  // wants a pipe slot
    READ_PIPE,   // between IS and A3
    READ_MISS,   // waits for its MSHR's fill
    READ_ERROR   // fill failed, error answer pending
  } read_state_e;

  typedef struct packed {
    read_state_e          state;
    paddr_t               paddr;
    logic [MSHR_ID_W-1:0] mshr;
    way_hint_t            way;
  } read_t;

  typedef struct packed {
    logic valid;
    logic id;
  } stage_t;

  read_t      [NUM_READS-1:0] read_q;
  stage_t                     is_q;
  stage_t                     rf_q;
  stage_t                     a0_q;
  walk_resp_t                 resp_q;

  // ==========================================================================
  // REQUESTS
  // ==========================================================================
  assign lsu_mmu_walk_ready_o = (read_q[mmu_lsu_walk_req_i.id].state == READ_EMPTY);

  // ==========================================================================
  // SLOT CLAIM
  // ==========================================================================
  // Reads alternate when both want the slot
  logic pick_id;
  logic last_q;

  always_comb begin
    logic want0;
    logic want1;
    want0   = (read_q[0].state == READ_READY);
    want1   = (read_q[1].state == READ_READY);
    claim_o = want0 || want1;
    pick_id = want1 && (!want0 || !last_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      is_q   <= '0;
      rf_q   <= '0;
      a0_q   <= '0;
      last_q <= 1'b0;
    end else begin
      is_q <= '{valid: claim_o, id: pick_id};
      rf_q <= is_q;
      a0_q <= rf_q;
      if (claim_o) begin
        last_q <= pick_id;
      end
    end
  end

  assign is_o = is_q.valid;

  always_comb begin
    op_o          = '0;
    op_o.valid    = a0_q.valid;
    op_o.load     = 1'b1;
    op_o.recycled = 1'b1;
    op_o.op       = op_t'(MEM_LOAD);
    op_o.size     = SIZE_D;
    op_o.walk     = 1'b1;
    op_o.walk_id  = a0_q.id;
    vaddr_o       = VADDR_W'(read_q[a0_q.id].paddr);
    hash_o        = read_q[a0_q.id].paddr[LINE_OFF_W+:SETPRED_HASH_W];
    way_o         = read_q[a0_q.id].way;
  end

  // ==========================================================================
  // OUTCOMES
  // ==========================================================================
  walk_outcome_t outcome;

  always_comb begin
    outcome = outcome_i[NUM_LS_PIPES-1];
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      if (outcome_i[p].valid) begin
        outcome = outcome_i[p];
      end
    end
  end

  // One answer a cycle, a read done in A3 before a failed fill
  logic error_pending;
  logic error_id;

  always_comb begin
    error_pending = 1'b0;
    error_id      = 1'b0;
    for (int r = NUM_READS - 1; r >= 0; r--) begin
      if (read_q[r].state == READ_ERROR) begin
        error_pending = 1'b1;
        error_id      = r[0];
      end
    end
  end

  logic outcome_answer;
  logic outcome_err;

  assign outcome_err    = outcome.err;
  assign outcome_answer = outcome.valid && (outcome.done || outcome_err);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_q <= '0;
    end else begin
      resp_q <= '0;
      if (outcome_answer) begin
        resp_q <= '{valid: 1'b1, data: outcome.data, err: outcome_err, id: outcome.id};
      end else if (error_pending) begin
        resp_q <= '{valid: 1'b1, data: '0, err: 1'b1, id: error_id};
      end
    end
  end

  assign lsu_mmu_walk_resp_o = resp_q;

  // ==========================================================================
  // READ STATE
  // ==========================================================================
  // A read resent after a set mispredict names its way and leaves the
  // predictor alone. Two PTE reads and a recycled load that share a hash but
  // not a way otherwise retrain the predictor for each other without end.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
    end else begin
      for (int r = 0; r < NUM_READS; r++) begin
        if ((read_q[r].state == READ_MISS) && dcu_event_i.valid && dcu_event_i.mshr_valid
            && (dcu_event_i.mshr == read_q[r].mshr)) begin
          read_q[r].state <= dcu_event_i.err ? READ_ERROR : READ_READY;
        end
      end

      if (!outcome_answer && error_pending) begin
        read_q[error_id].state <= READ_EMPTY;
      end

      if (outcome.valid) begin
        if (outcome_answer) begin
          read_q[outcome.id].state <= READ_EMPTY;
        end else if ((outcome.reason == REJ_MISS) && !outcome.ready_now) begin
          read_q[outcome.id].state <= READ_MISS;
          read_q[outcome.id].mshr  <= outcome.mshr;
        end else begin
          read_q[outcome.id].state <= READ_READY;
        end
        if (outcome.reason == REJ_SET_MISPREDICT) begin
          read_q[outcome.id].way <= '{valid: 1'b1, way: outcome.way};
        end
      end

      if (claim_o) begin
        read_q[pick_id].state <= READ_PIPE;
      end

      if (mmu_lsu_walk_req_i.valid && lsu_mmu_walk_ready_o) begin
        read_q[mmu_lsu_walk_req_i.id].state <= READ_READY;
        read_q[mmu_lsu_walk_req_i.id].paddr <= mmu_lsu_walk_req_i.paddr;
        read_q[mmu_lsu_walk_req_i.id].way   <= '0;
      end
    end
  end

endmodule

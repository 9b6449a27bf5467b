// STAs that missed the DTLB, sent again through LS1 when a walk ends.
module enc_lsu_sta_retry
  import enc_pkg::*;
  import enc_lsu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // FLUSHES
  // verilator lint_off UNUSEDSIGNAL
  // Only the valid bits and the SQ ids decide
  input flush_t    gct_flush_i,
  input redirect_t fxu_redirect_i,
  // verilator lint_on UNUSEDSIGNAL
  input lsq_id_t   sq_head_i,

  // ONE ENTRY PER PIPE
  input  sta_retry_t [NUM_LS_PIPES-1:0] sta_retry_i,
  output logic       [NUM_LS_PIPES-1:0] room_o,
  input  logic                          mmu_fill_i,

  // PIPE SLOT, CLAIMED A CYCLE BEFORE IS WHEN NO PTE READ CLAIMS IT
  input  logic                        walk_claim_i,
  output logic                        claim_o,
  output logic                        is_o,
  output ls_op_t                      op_o,
  output vaddr_t                      vaddr_o,
  output logic   [SETPRED_HASH_W-1:0] hash_o
);

  typedef enum logic [1:0] {
    RETRY_EMPTY,
    RETRY_WAIT,   // waits for the end of a walk
    RETRY_READY,  // wants a pipe slot
    RETRY_PIPE    // between IS and A0
  } retry_state_e;

  typedef struct packed {
    retry_state_e state;
    ls_op_t       op;
    vaddr_t       vaddr;
  } entry_t;

  typedef struct packed {
    logic valid;
    logic idx;
  } stage_t;

  entry_t [NUM_LS_PIPES-1:0] entry_q;
  stage_t                    is_q;
  stage_t                    rf_q;
  stage_t                    a0_q;

  function automatic logic killed(lsq_id_t sq_id);
    return gct_flush_i.valid ||
        (fxu_redirect_i.valid && !lsq_before(sq_id, fxu_redirect_i.sq_id, sq_head_i));
  endfunction

  // ==========================================================================
  // SLOT CLAIM
  // ==========================================================================
  logic pick;

  always_comb begin
    logic want0;
    logic want1;
    want0   = (entry_q[0].state == RETRY_READY) && !killed(entry_q[0].op.sq_id);
    want1   = (entry_q[1].state == RETRY_READY) && !killed(entry_q[1].op.sq_id);
    claim_o = (want0 || want1) && !walk_claim_i;
    pick    = !want0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      is_q <= '0;
      rf_q <= '0;
      a0_q <= '0;
    end else begin
      is_q       <= '{valid: claim_o, idx: pick};
      rf_q       <= is_q;
      rf_q.valid <= is_q.valid && !killed(entry_q[is_q.idx].op.sq_id);
      a0_q       <= rf_q;
      a0_q.valid <= rf_q.valid && !killed(entry_q[rf_q.idx].op.sq_id);
    end
  end

  assign is_o = is_q.valid;

  always_comb begin
    op_o          = entry_q[a0_q.idx].op;
    op_o.valid    = a0_q.valid;
    op_o.recycled = 1'b1;
    vaddr_o       = entry_q[a0_q.idx].vaddr;
    hash_o        = entry_q[a0_q.idx].vaddr[LINE_OFF_W+:SETPRED_HASH_W];
  end

  // ==========================================================================
  // ENTRIES
  // ==========================================================================
  always_comb begin
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      // An STA in A3 takes the entry at the end of this cycle
      room_o[p] = (entry_q[p].state == RETRY_EMPTY) && !sta_retry_i[p].valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else begin
      for (int p = 0; p < NUM_LS_PIPES; p++) begin
        if ((entry_q[p].state == RETRY_WAIT) && mmu_fill_i) begin
          entry_q[p].state <= RETRY_READY;
        end
        if ((entry_q[p].state inside {RETRY_WAIT, RETRY_READY}) && killed(
                entry_q[p].op.sq_id
            )) begin
          entry_q[p].state <= RETRY_EMPTY;
        end
      end

      if (claim_o) begin
        entry_q[pick].state <= RETRY_PIPE;
      end

      // The entry is free once its STA is back in A0, or was removed
      if (is_q.valid && killed(entry_q[is_q.idx].op.sq_id)) begin
        entry_q[is_q.idx].state <= RETRY_EMPTY;
      end
      if (rf_q.valid && killed(entry_q[rf_q.idx].op.sq_id)) begin
        entry_q[rf_q.idx].state <= RETRY_EMPTY;
      end
      if (a0_q.valid) begin
        entry_q[a0_q.idx].state <= RETRY_EMPTY;
      end

      for (int p = 0; p < NUM_LS_PIPES; p++) begin
        if (sta_retry_i[p].valid && !killed(sta_retry_i[p].op.sq_id)) begin
          entry_q[p].state <= sta_retry_i[p].ready_now ? RETRY_READY : RETRY_WAIT;
          entry_q[p].op    <= sta_retry_i[p].op;
          entry_q[p].vaddr <= sta_retry_i[p].vaddr;
        end
      end
    end
  end

endmodule

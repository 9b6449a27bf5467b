// Fetch target queue: predicted blocks waiting for the IFU.
module enc_bpu_ftq
  import enc_pkg::*;
  import enc_bpu_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       flush_i,
  input  logic                       push_i,
  input  ftq_entry_t                 push_entry_i,
  output logic       [FTQ_IDX_W-1:0] push_idx_o,
  output logic       [  FTQ_IDX_W:0] count_o,
  output logic                       valid_o,
  output ftq_entry_t                 entry_o,
  input  logic                       ready_i
);

  // ==========================================================================
  // STORAGE
  // ==========================================================================
  ftq_slot_t                 entry_q [FTQ_DEPTH];
  logic      [FTQ_IDX_W-1:0] head_q;
  logic      [FTQ_IDX_W-1:0] tail_q;
  logic      [  FTQ_IDX_W:0] count_q;
  logic                      empty;
  logic                      pop;

  assign empty      = (count_q == '0);
  assign push_idx_o = tail_q;
  assign count_o    = count_q;

  /* verilator lint_off UNUSEDSIGNAL */  // the rest is rebuilt or still zero
  function automatic ftq_slot_t pack(ftq_entry_t entry);
    /* verilator lint_on UNUSEDSIGNAL */
    ftq_slot_t slot;

    slot.start_pc        = entry.start_pc[VADDR_W-1:1];
    slot.taken           = entry.taken;
    slot.has_branch      = entry.meta.btb_hit;
    slot.branch_slot     = entry.br_pc[BLOCK_OFF_W-1:1];
    slot.branch_rvc      = (entry.end_pc[2:0] - entry.br_pc[2:0]) == 3'd2;
    slot.branch_kind     = entry.br_kind;
    slot.target          = entry.target[VADDR_W-1:1];
    slot.ghist           = entry.meta.ghist;
    slot.btb_way         = entry.meta.btb_way;
    slot.btb_ctr         = entry.meta.btb_ctr;
    slot.cond_first      = entry.meta.cond_first;
    slot.cond_first_slot = entry.meta.cond_first_slot;
    slot.pht_hit         = entry.meta.pht_hit;
    slot.pht_slot        = entry.meta.pht_slot;
    slot.pht_ctr         = entry.meta.pht_ctr;
    slot.ctb_hit         = entry.meta.ctb_hit;
    slot.sdt_taken       = entry.sdt_taken;
    slot.ras_ptr         = entry.meta.ras_ptr;
    slot.ras_alloc       = entry.meta.ras_alloc;
    slot.ras_top         = entry.meta.ras_top[VADDR_W-1:1];
    return slot;
  endfunction

  function automatic ftq_entry_t unpack(ftq_slot_t slot, logic [FTQ_IDX_W-1:0] index);
    ftq_entry_t                         entry;
    logic       [VADDR_W-1:BLOCK_OFF_W] block_next;
    logic       [        BLOCK_OFF_W:0] branch_end;

    // A taken entry ends after its branch, possibly in the next block
    block_next = slot.start_pc[VADDR_W-1:BLOCK_OFF_W] + 1'b1;
    branch_end = {1'b0, slot.branch_slot, 1'b0} + (slot.branch_rvc ? 6'd2 : 6'd4);

    entry = '0;
    entry.start_pc = {slot.start_pc, 1'b0};
    entry.end_pc = {block_next, BLOCK_OFF_W'(0)};
    if (slot.taken) begin
      entry.end_pc = {
        branch_end[BLOCK_OFF_W] ? block_next : slot.start_pc[VADDR_W-1:BLOCK_OFF_W],
        branch_end[BLOCK_OFF_W-1:0]
      };
    end
    entry.taken = slot.taken;
    entry.br_pc        = slot.has_branch
                         ? {slot.start_pc[VADDR_W-1:BLOCK_OFF_W], slot.branch_slot, 1'b0} : '0;
    entry.br_kind = slot.branch_kind;
    entry.target = {slot.target, 1'b0};
    entry.meta.ghist = slot.ghist;
    entry.meta.btb_hit = slot.has_branch;
    entry.meta.btb_way = slot.btb_way;
    entry.meta.btb_ctr = slot.btb_ctr;
    entry.meta.cond_first = slot.cond_first;
    entry.meta.cond_first_slot = slot.cond_first_slot;
    entry.meta.pht_hit = slot.pht_hit;
    entry.meta.pht_slot = slot.pht_slot;
    entry.meta.pht_ctr = slot.pht_ctr;
    entry.meta.ctb_hit = slot.ctb_hit;
    entry.sdt_taken = slot.sdt_taken;
    entry.meta.ras_ptr = slot.ras_ptr;
    entry.meta.ras_alloc = slot.ras_alloc;
    entry.meta.ras_top = {slot.ras_top, 1'b0};
    entry.ftq_idx = index;
    return entry;
  endfunction

  // An empty queue passes the entry being written straight through
  assign valid_o = !flush_i && (!empty || push_i);
  assign entry_o = empty ? push_entry_i : unpack(entry_q[head_q], head_q);
  assign pop     = valid_o && ready_i;

  always_ff @(posedge clk_i) begin
    if (push_i && !flush_i) begin
      entry_q[tail_q] <= pack(push_entry_i);
    end
  end

  // ==========================================================================
  // POINTERS
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else if (flush_i) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + (FTQ_IDX_W + 1)'(push_i) - (FTQ_IDX_W + 1)'(pop);
    end
  end

endmodule

// F2 of the fetch pipe: check against the FTQ, miss allocation and the packet to the IDU.
module enc_ifu_f2
  import enc_pkg::*;
  import enc_ifu_pkg::*;
(
  input  logic                                       clk_i,
  input  logic                                       rst_ni,
  input  logic                                       restart_i,
  input  vaddr_t                                     restart_pc_i,
  input  logic                                       f1_move_i,
  input  chunk_t                                     f1_chunk_i,
  input  logic          [IC_WAYS-1:0]                f1_way_hit_i,
  input  logic          [IC_WAYS-1:0]                f1_way_valid_i,
  input  logic                                       f1_fault_i,
  input  exc_cause_e                                 f1_cause_i,
  input  line_t                                      f1_line_i,
  input  chunk_data_t                                f1_data_i,
  input  logic                                       f1_filled_i,
  input  logic          [FETCH_GRANULES-1:0]         pmp_fault_i,
  input  logic                                       check_known_i,
  /* verilator lint_off UNUSEDSIGNAL */  // start and index are not needed once the chunk matches
  input  ftq_entry_t                                 check_entry_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                                       fetch_ready_i,
  input  miss_state_e   [NUM_MISS-1:0]               miss_state_i,
  input  line_t         [NUM_MISS-1:0]               miss_line_i,
  input  logic          [NUM_MISS-1:0][IC_WAY_W-1:0] miss_way_i,
  input  logic                                       miss_free_i,
  input  logic                                       miss_done_i,
  input  fence_state_e                               fence_state_i,
  output logic                                       valid_o,
  output vline_t                                     vline_o,
  output logic                                       consume_o,
  output logic                                       resteer_o,
  output logic                                       fault_deliver_o,
  output vaddr_t                                     expect_pc_o,
  output logic          [WINDOW_PTR_W:0]             check_ptr_o,
  output logic                                       tail_pending_o,
  output logic                                       miss_alloc_o,
  output line_t                                      miss_alloc_line_o,
  output logic          [IC_WAY_W-1:0]               miss_alloc_way_o,
  output logic          [NUM_MISS-1:0]               miss_consume_o,
  output logic                                       miss_wait_o,
  output logic                                       demand_wait_o,
  output logic                                       out_valid_o,
  output fetch_packet_t                              out_o
);

  // ==========================================================================
  // CHECK AGAINST THE FTQ
  // ==========================================================================
  logic                      f2_valid_q;
  chunk_t                    f2_chunk_q;
  chunk_t                    f2_next_q;
  logic                      f2_hit_q;
  logic                      f2_fault_q;
  logic [FETCH_GRANULES-1:0] f2_pmp_fault_q;
  exc_cause_e                f2_cause_q;
  line_t                     f2_line_q;
  logic                      f2_filled_q;
  chunk_data_t               f2_data_q;
  logic        [IC_WAYS-1:0] f2_way_valid_q;
  logic                      f2_consume;
  logic                      resteer;
  logic                      fault_deliver;
  vaddr_t                    expect_pc_q;
  logic     [WINDOW_PTR_W:0] check_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_valid_q  <= 1'b0;
      f2_filled_q <= 1'b0;
    end else begin
      if (restart_i || resteer || fault_deliver) begin
        f2_valid_q <= 1'b0;
      end else if (f1_move_i) begin
        f2_valid_q <= 1'b1;
      end else if (f2_consume) begin
        f2_valid_q <= 1'b0;
      end
      if (f1_move_i) begin
        f2_filled_q <= f1_filled_i || miss_done_i;
      end else if (miss_done_i) begin
        f2_filled_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (f1_move_i) begin
      f2_chunk_q     <= f1_chunk_i;
      f2_next_q      <= f1_chunk_i + 1'b1;
      f2_hit_q       <= f1_way_hit_i != '0;
      f2_fault_q     <= f1_fault_i;
      f2_pmp_fault_q <= pmp_fault_i;
      f2_cause_q     <= f1_cause_i;
      f2_line_q      <= f1_line_i;
      f2_data_q      <= f1_data_i;
      f2_way_valid_q <= f1_way_valid_i;
    end
  end

  logic                      out_valid_q;
  logic                      out_free;
  logic                      chunk_match;
  logic       [NUM_MISS-1:0] miss_error_hit;
  logic       [NUM_MISS-1:0] miss_busy_hit;
  logic                      fault;
  logic                      deliver;
  logic                      miss_drop;
  logic                      tail_pending_q;
  logic       [         4:0] tail_last_q;
  line_t                     f2_line;

  assign out_free = !out_valid_q || fetch_ready_i;
  assign chunk_match = (f2_chunk_q == expect_pc_q[VADDR_W-1:CHUNK_OFF_W]);
  assign f2_line = f2_line_q;

  always_comb begin
    for (int index = 0; index < NUM_MISS; index++) begin
      miss_error_hit[index] = (miss_state_i[index] == MISS_ERROR) && (miss_line_i[index] == f2_line);
      miss_busy_hit[index]  = (miss_state_i[index] inside {MISS_REQUEST, MISS_FILL})
                              && (miss_line_i[index] == f2_line);
    end
  end

  // PMP: a refused first granule faults the packet, a refused later one
  // cuts the packet before it, and the chunk is fetched again from there
  logic [FETCH_GRANULES-1:0] pmp_ahead;
  logic                      pmp_first;
  logic                      pmp_cut;
  logic [4:0]                pmp_cut_at;

  always_comb begin
    pmp_ahead  = f2_pmp_fault_q & ({FETCH_GRANULES{1'b1}} << expect_pc_q[CHUNK_OFF_W-1:2]);
    pmp_first  = pmp_ahead[expect_pc_q[CHUNK_OFF_W-1:2]];
    pmp_cut_at = 5'd16;
    for (int g = FETCH_GRANULES - 1; g >= 0; g--) begin
      if (pmp_ahead[g]) begin
        pmp_cut_at = 5'(4 * g);
      end
    end
  end

  assign fault = f2_fault_q || pmp_first || (!f2_hit_q && (miss_error_hit != '0));
  assign deliver       = !restart_i && f2_valid_q && chunk_match && (f2_hit_q || fault)
                         && check_known_i && out_free;
  assign fault_deliver = deliver && fault;
  assign miss_drop = !restart_i && f2_valid_q && chunk_match && !f2_hit_q && !fault;
  assign resteer = !restart_i && f2_valid_q && (!chunk_match || miss_drop);
  assign f2_consume = deliver || resteer;
  assign miss_consume_o = fault_deliver && !f2_fault_q ? miss_error_hit : '0;

  // ==========================================================================
  // MISS ALLOCATION
  // ==========================================================================
  logic                miss_alloc;
  logic [IC_WAY_W-1:0] victim_q;
  logic [IC_WAY_W-1:0] victim;
  logic                miss_wait_q;
  logic                demand_wait_q;

  always_comb begin
    victim = victim_q;
    for (int way = IC_WAYS - 1; way >= 0; way--) begin
      if (!f2_way_valid_q[way]) begin
        victim = IC_WAY_W'(way);
      end
    end
    // Two fills in one set must not share a way
    for (int index = 0; index < NUM_MISS; index++) begin
      if ((miss_state_i[index] inside {MISS_REQUEST, MISS_FILL}) && (ic_set_of(
              miss_line_i[index]
          ) == ic_set_of(
              f2_line
          )) && (miss_way_i[index] == victim)) begin
        victim = victim + 1'b1;
      end
    end
  end

  // A fill that finished after this chunk read the tags is not asked for again
  assign miss_alloc      = miss_drop && !f2_filled_q && !miss_done_i && (miss_busy_hit == '0)
                           && miss_free_i && (fence_state_i == FENCE_IDLE);
  assign miss_alloc_line_o = f2_line;
  assign miss_alloc_way_o = victim;

  // A demand miss that found both buffers busy keeps prefetches off the
  // buffers until it allocates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      demand_wait_q <= 1'b0;
    end else if (restart_i || miss_alloc || deliver) begin
      demand_wait_q <= 1'b0;
    end else if (miss_drop && !f2_filled_q && !miss_done_i && (miss_busy_hit == '0)
                 && !miss_free_i) begin
      demand_wait_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_q    <= '0;
      miss_wait_q <= 1'b0;
    end else begin
      if (miss_alloc) begin
        victim_q <= victim_q + 1'b1;
      end
      if (restart_i || miss_done_i || (fence_state_i == FENCE_RELEASE)) begin
        miss_wait_q <= 1'b0;
      end else if (miss_drop && !f2_filled_q) begin
        miss_wait_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // PACKET
  // ==========================================================================
  fetch_packet_t       packet;
  logic                packet_final;
  logic                tail_next;
  logic          [4:0] tail_last_next;

  always_comb begin
    logic [3:0] branch_offset;
    logic       branch_wide;
    logic [4:0] branch_end;
    logic [4:0] entry_last;

    packet = '0;
    packet.pc = {f2_chunk_q, CHUNK_OFF_W'(0)};
    packet.data = fault ? '0 : f2_data_q;
    packet.first = expect_pc_q[CHUNK_OFF_W-1:0];
    packet.last = 5'd16;
    packet.exc.valid = fault;
    packet.exc.cause = f2_fault_q ? f2_cause_q : EXC_INSTR_ACCESS;
    pmp_cut = 1'b0;
    packet.pred_kind = check_entry_i.br_kind;
    packet.pred_target = check_entry_i.target;
    packet.meta = check_entry_i.meta;
    packet.sdt_taken = f2_chunk_q[0] ? check_entry_i.sdt_taken[15:8] : check_entry_i.sdt_taken[7:0];
    packet_final = 1'b0;
    tail_next = 1'b0;
    tail_last_next = '0;

    branch_offset = check_entry_i.br_pc[CHUNK_OFF_W-1:0];
    branch_wide = (f2_data_q[{branch_offset, 3'b000}+:2] == 2'b11);
    branch_end = {1'b0, branch_offset} + (branch_wide ? 5'd4 : 5'd2);
    entry_last    = (check_entry_i.end_pc[CHUNK_OFF_W-1:0] == '0) ? 5'd16
                                                                  : {1'b0, check_entry_i.end_pc[CHUNK_OFF_W-1:0]};

    if (check_entry_i.taken && !fault) begin
      // The branch length comes from the fetched bytes, not from the BTB
      if (tail_pending_q) begin
        packet.last  = tail_last_q;
        packet_final = 1'b1;
      end else if (check_entry_i.br_pc[VADDR_W-1:CHUNK_OFF_W] == f2_chunk_q) begin
        packet.pred_taken  = 1'b1;
        packet.pred_offset = branch_offset;
        if (branch_end <= 5'd16) begin
          packet.last  = branch_end;
          packet_final = 1'b1;
        end else begin
          tail_next      = 1'b1;
          tail_last_next = branch_end - 5'd16;
        end
      end
    end else begin
      if (((check_entry_i.end_pc[VADDR_W-1:CHUNK_OFF_W] == f2_chunk_q)
           && (check_entry_i.end_pc[CHUNK_OFF_W-1:0] != '0))
          || ((check_entry_i.end_pc[VADDR_W-1:CHUNK_OFF_W] == f2_next_q)
              && (check_entry_i.end_pc[CHUNK_OFF_W-1:0] == '0))) begin
        packet.last  = entry_last;
        packet_final = 1'b1;
      end
    end

    if (!fault && (pmp_cut_at < packet.last)) begin
      pmp_cut            = 1'b1;
      packet.pmp_cut     = 1'b1;
      packet.last        = pmp_cut_at;
      packet.pred_taken  = 1'b0;
      packet_final       = 1'b0;
      tail_next          = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_pc_q    <= '0;
      check_ptr_q    <= '0;
      tail_pending_q <= 1'b0;
      tail_last_q    <= '0;
      out_valid_q    <= 1'b0;
    end else if (restart_i) begin
      expect_pc_q    <= restart_pc_i;
      check_ptr_q    <= '0;
      tail_pending_q <= 1'b0;
      out_valid_q    <= 1'b0;
    end else begin
      if (deliver) begin
        out_valid_q    <= 1'b1;
        tail_pending_q <= tail_next;
        tail_last_q    <= tail_last_next;
        if (pmp_cut) begin
          expect_pc_q <= {f2_chunk_q, pmp_cut_at[CHUNK_OFF_W-1:0]};
        end else if (packet_final) begin
          check_ptr_q <= check_ptr_q + 1'b1;
          expect_pc_q <= check_entry_i.taken ? check_entry_i.target : check_entry_i.end_pc;
        end else begin
          expect_pc_q <= {f2_next_q, CHUNK_OFF_W'(0)};
        end
      end else if (fetch_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // OUTPUT
  // ==========================================================================
  fetch_packet_t out_q;

  always_ff @(posedge clk_i) begin
    if (deliver) begin
      out_q <= packet;
    end
  end

  assign valid_o         = f2_valid_q;
  assign vline_o         = f2_chunk_q[CHUNK_W-1:LINE_CHUNK_W];
  assign consume_o       = f2_consume;
  assign resteer_o       = resteer;
  assign fault_deliver_o = fault_deliver;
  assign expect_pc_o     = expect_pc_q;
  assign check_ptr_o     = check_ptr_q;
  assign tail_pending_o  = tail_pending_q;
  assign miss_alloc_o    = miss_alloc;
  assign miss_wait_o     = miss_wait_q;
  assign demand_wait_o   = demand_wait_q;
  assign out_valid_o     = out_valid_q;
  assign out_o           = out_q;

endmodule

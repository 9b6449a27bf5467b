// Group entries of the completion table with their live and done bits and the head and tail.
module enc_gct_table
  import enc_pkg::*;
  import enc_gct_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            rst_ni,

  // ALLOCATION AND RENAME
  input  logic                            dispatch_i,
  // Only the fields the table keeps are read from the group and its rename
  /* verilator lint_off UNUSEDSIGNAL */
  input  disp_group_t                     dispatch_group_i,
  input  ren_group_t                      rename_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // FINISHES AND MISPREDICTS
  // Branch outcome fields of the finishes serve the resume pc and other units
  /* verilator lint_off UNUSEDSIGNAL */
  input  finish_t [FINISH_BUSES-1:0]      finish_i,
  input  sys_req_t                        sys_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                            sys_traps_i,
  input  logic                            redirect_i,
  input  gct_tag_t                        redirect_gct_i,
  input  logic [SLOT_W-1:0]               redirect_slot_i,

  // HEAD CONTROL
  input  logic                            complete_i,
  input  logic                            flush_i,
  input  logic                            refetch_i,       // head control goes to HEAD_FLUSH

  // POINTERS AND OCCUPANCY
  output gct_tag_t                        head_o,
  output gct_tag_t                        tail_o,
  output logic [GCT_IDX_W-1:0]            free_o,
  output logic                            empty_o,
  output logic [GCT_DEPTH-1:0][SLOTS-1:0] live_o,

  // HEAD ENTRY
  output gct_entry_t                      head_entry_o,
  output logic [SLOTS-1:0]                head_live_o,
  output logic [SLOTS-1:0]                head_done_o,
  output logic                            head_renamed_o,
  output logic [4:0]                      head_fflags_o
);

  // ==========================================================================
  // DECLARATIONS
  // ==========================================================================
  gct_entry_t                       entry_q [GCT_DEPTH];
  logic [GCT_DEPTH-1:0][SLOTS-1:0]  live_q;
  logic [GCT_DEPTH-1:0][SLOTS-1:0]  done_q;
  logic [GCT_DEPTH-1:0]             renamed_q;
  logic [GCT_DEPTH-1:0][4:0]        fflags_q;        // slot 0
  logic [GCT_DEPTH-1:0][4:0]        trim_fflags_q;   // slots a mispredict can trim
  logic [GCT_DEPTH-1:0][SLOTS-1:0]  live_d;
  logic [GCT_DEPTH-1:0][SLOTS-1:0]  done_d;
  logic [GCT_DEPTH-1:0]             renamed_d;
  logic [GCT_DEPTH-1:0][4:0]        fflags_d;
  logic [GCT_DEPTH-1:0][4:0]        trim_fflags_d;
  gct_tag_t                         head_q;
  gct_tag_t                         tail_q;
  gct_tag_t                         head_d;
  gct_tag_t                         tail_d;
  logic [GCT_IDX_W-1:0]             free_q;
  logic                             empty_q;

  // ==========================================================================
  // HEAD VIEW
  // ==========================================================================
  // Head entry select, written out so no index past the table is read
  always_comb begin
    head_entry_o   = entry_q[0];
    head_live_o    = live_q[0];
    head_done_o    = done_q[0];
    head_renamed_o = renamed_q[0];
    head_fflags_o  = fflags_q[0] | trim_fflags_q[0];
    for (int e = 1; e < GCT_DEPTH; e++) begin
      if (head_q.idx == GCT_IDX_W'(e)) begin
        head_entry_o   = entry_q[e];
        head_live_o    = live_q[e];
        head_done_o    = done_q[e];
        head_renamed_o = renamed_q[e];
        head_fflags_o  = fflags_q[e] | trim_fflags_q[e];
      end
    end
  end

  // ==========================================================================
  // TABLE UPDATE
  // ==========================================================================
  always_comb begin
    live_d        = live_q;
    done_d        = done_q;
    renamed_d     = renamed_q;
    fflags_d      = fflags_q;
    trim_fflags_d = trim_fflags_q;

    // Finishes
    for (int b = 0; b < FINISH_BUSES; b++) begin
      for (int e = 0; e < GCT_DEPTH; e++) begin
        for (int k = 0; k < SLOTS; k++) begin
          if (finish_i[b].valid && !finish_i[b].exc.valid && finish_i[b].gct.idx == GCT_IDX_W'(e)
              && finish_i[b].slot == SLOT_W'(k) && in_flight(
                  finish_i[b].gct, head_q, tail_q
              )) begin
            done_d[e][k] = 1'b1;
          end
        end
      end
    end
    for (int e = 0; e < GCT_DEPTH; e++) begin
      for (int k = 0; k < SLOTS; k++) begin
        if (sys_i.valid && !sys_traps_i && sys_i.gct.idx == GCT_IDX_W'(e)
            && sys_i.slot == SLOT_W'(k)
            && in_flight(
                sys_i.gct, head_q, tail_q
            )) begin
          done_d[e][k] = 1'b1;
        end
      end
    end

    // Rename results
    if (rename_i.valid) begin
      renamed_d[rename_i.gct.idx] = 1'b1;
    end

    // Mispredict trims the branch's own group
    if (redirect_i) begin
      for (int k = 0; k < SLOTS; k++) begin
        if (SLOT_W'(k) > redirect_slot_i) begin
          live_d[redirect_gct_i.idx][k] = 1'b0;
        end
      end
      if (redirect_slot_i < SLOT_W'(SLOTS - 1)) begin
        trim_fflags_d[redirect_gct_i.idx] = '0;
      end
    end

    // Flags accrue only from slots still live after this cycle's trim.
    // Slots 1 and 2 keep theirs apart for a mispredict to clear. A group
    // holds one branch at most and the branch raises no flag, so with three
    // slots that field holds exactly the flags of the slots a trim removes.
    for (int b = 0; b < FINISH_BUSES; b++) begin
      for (int e = 0; e < GCT_DEPTH; e++) begin
        for (int k = 0; k < SLOTS; k++) begin
          if (finish_i[b].valid && !finish_i[b].exc.valid && finish_i[b].gct.idx == GCT_IDX_W'(e)
              && finish_i[b].slot == SLOT_W'(k) && in_flight(
                  finish_i[b].gct, head_q, tail_q
              ) && live_d[e][k]) begin
            if (k == 0) begin
              fflags_d[e] = fflags_d[e] | finish_i[b].fflags;
            end else begin
              trim_fflags_d[e] = trim_fflags_d[e] | finish_i[b].fflags;
            end
          end
        end
      end
    end

    // Allocation; ops without execution and exception finish at dispatch
    if (dispatch_i) begin
      renamed_d[tail_q.idx]     = 1'b0;
      fflags_d[tail_q.idx]      = '0;
      trim_fflags_d[tail_q.idx] = '0;
      for (int k = 0; k < SLOTS; k++) begin
        live_d[tail_q.idx][k] = dispatch_group_i.uop[k].valid;
        done_d[tail_q.idx][k] = !dispatch_group_i.uop[k].valid
                             || (dispatch_group_i.uop[k].fu == FU_NONE
                                 && !dispatch_group_i.uop[k].exc.valid);
      end
    end
  end

  // Pointers
  always_comb begin
    head_d = complete_i ? gct_next(head_q) : head_q;
    tail_d = tail_q;
    if (dispatch_i) begin
      tail_d = gct_next(tail_q);
    end
    if (redirect_i) begin
      tail_d = gct_next(redirect_gct_i);
    end
    if (flush_i) begin
      tail_d = head_d;
    end
  end

  // ==========================================================================
  // REGISTERS
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q        <= '0;
      done_q        <= '0;
      renamed_q     <= '0;
      fflags_q      <= '0;
      trim_fflags_q <= '0;
      head_q        <= '0;
      tail_q        <= '0;
      free_q        <= GCT_IDX_W'(GCT_DEPTH);
      empty_q       <= 1'b1;
    end else begin
      live_q        <= live_d;
      done_q        <= done_d;
      renamed_q     <= renamed_d;
      fflags_q      <= fflags_d;
      trim_fflags_q <= trim_fflags_d;
      head_q        <= head_d;
      tail_q        <= tail_d;

      // Free entries and empty, as the IDU sees them next cycle
      if (tail_d.wrap == head_d.wrap) begin
        free_q <= GCT_IDX_W'(GCT_DEPTH) - (tail_d.idx - head_d.idx);
      end else begin
        free_q <= head_d.idx - tail_d.idx;
      end
      empty_q <= (tail_d == head_d) && !refetch_i;
    end
  end

  // Entry payload is not reset; live and done bits guard it
  always_ff @(posedge clk_i) begin
    if (dispatch_i) begin
      entry_q[tail_q.idx].length     <= dispatch_group_i.length;
      entry_q[tail_q.idx].serial     <= dispatch_group_i.serial;
      entry_q[tail_q.idx].has_branch <= dispatch_group_i.br.valid;
      for (int k = 0; k < SLOTS; k++) begin
        entry_q[tail_q.idx].slot[k].first     <= dispatch_group_i.uop[k].first;
        entry_q[tail_q.idx].slot[k].pc_offset <= dispatch_group_i.uop[k].pc_offset;
        entry_q[tail_q.idx].slot[k].rvc       <= dispatch_group_i.uop[k].rvc;
        entry_q[tail_q.idx].slot[k].dst_valid <= dispatch_group_i.uop[k].dst_valid;
        entry_q[tail_q.idx].slot[k].dst       <= dispatch_group_i.uop[k].dst;
        entry_q[tail_q.idx].slot[k].is_load   <= dispatch_group_i.uop[k].fu == FU_LD;
        entry_q[tail_q.idx].slot[k].is_store  <= dispatch_group_i.uop[k].fu == FU_STA;
      end
    end
    if (rename_i.valid) begin
      for (int k = 0; k < SLOTS; k++) begin
        entry_q[rename_i.gct.idx].slot[k].pdst <= rename_i.uop[k].pdst;
        if (rename_i.br.slot == SLOT_W'(k)) begin
          entry_q[rename_i.gct.idx].bq_id <= rename_i.uop[k].bq_id;
        end
      end
    end
  end

  // ==========================================================================
  // OUTPUTS
  // ==========================================================================
  assign head_o  = head_q;
  assign tail_o  = tail_q;
  assign free_o  = free_q;
  assign empty_o = empty_q;
  assign live_o  = live_q;

endmodule

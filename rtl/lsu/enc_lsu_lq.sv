// Load queue: in-flight loads, their addresses, ordering searches and recycle.
module enc_lsu_lq
  import enc_pkg::*;
  import enc_lsu_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,

  // FLUSH AND COMPLETION
  // verilator lint_off UNUSEDSIGNAL
  // Shared structs carry fields this module does not read
  input  flush_t                                 gct_flush_i,
  input  redirect_t                              fxu_redirect_i,
  input  complete_t                              gct_complete_i,

  // ALLOCATION
  input  logic                                   alloc_i,
  input  logic [1:0]                             alloc_count_i,
  input  ren_group_t                             map_rename_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [SLOTS-1:0]                       dep_flagged_i,
  input  logic                                   rename_alone_i,
  input  logic [SLOTS-1:0][DEP_INDEX_W-1:0]      dep_index_i,
  output logic [LSQ_IDX_W:0]                     lq_free_o,
  output lsq_id_t                                lq_tail_o,

  // RECORDS FROM THE PIPES
  input  addr_rec_t [NUM_LS_PIPES-1:0]           addr_i,
  input  page_rec_t [NUM_LS_PIPES-1:0]           page_i,
  input  outcome_t  [NUM_LS_PIPES-1:0]           outcome_i,

  // SEARCHES
  input  lq_search_t [NUM_LS_PIPES-1:0]          sta_search_i,
  output lq_hit_t    [NUM_LS_PIPES-1:0]          sta_hit_o,
  output logic       [NUM_LS_PIPES-1:0]          sta_cancel_o,   // every A2 hit is rejected in A3
  input  lq_search_t [NUM_LS_PIPES-1:0]          load_search_i,
  output lq_hit_t    [NUM_LS_PIPES-1:0]          load_hit_o,

  // WAKE CONDITIONS
  // verilator lint_off UNUSEDSIGNAL
  // Shared structs carry fields this module does not read
  input  line_event_t                            dcu_event_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                                   mmu_fill_i,
  input  logic                                   walk_claim_i,   // a PTE read takes LS1 in IS
  input  sq_vec_t                                sq_data_valid_i,
  input  lsq_id_t                                sq_noaddr_id_i,
  input  lsq_id_t                                sq_head_i,
  output lq_vec_t                                flagged_o,
  output lq_vec_t                                alone_o,
  output lsq_id_t                                lq_head_o,

  // HEAD OP
  output head_entry_t                            head_entry_o,
  input  logic                                   hold_i,

  // RECYCLE
  output recycle_t  [NUM_LS_PIPES-1:0]           recycle_o,
  output ls_op_t    [NUM_LS_PIPES-1:0]           recycle_op_o,
  output vaddr_t    [NUM_LS_PIPES-1:0]           recycle_vaddr_o,
  output logic [NUM_LS_PIPES-1:0][SETPRED_HASH_W-1:0] recycle_hash_o
);

  // ==========================================================================
  // STATE
  // ==========================================================================
  lsq_id_t                          head_q;
  lsq_id_t                          tail_q;
  logic [LSQ_IDX_W:0]               free_q;
  lq_info_t [LQ_DEPTH-1:0]          info_q;
  lq_vec_t                          flagged_q;
  lq_vec_t                          alone_q;       // only instruction of its group
  vaddr_t   [LQ_DEPTH-1:0]          vaddr_q;
  byte_mask_t [LQ_DEPTH-1:0]        mask_q;
  logic [LQ_DEPTH-1:0][SETPRED_HASH_W-1:0] hash_q;
  logic [LQ_DEPTH-1:0][PPN_W-1:0]   ppn_q;
  acc_ctx_t [LQ_DEPTH-1:0]          ctx_q;
  lq_vec_t                          addr_valid_q;
  lq_vec_t                          ppn_valid_q;
  lq_vec_t                          exposed_q;     // address recorded and not since rejected
  lq_vec_t                          marked_q;      // line left the cache after the record
  lq_vec_t                          fill_err_q;
  lq_state_e [LQ_DEPTH-1:0]         state_q;
  reject_e   [LQ_DEPTH-1:0]         reason_q;
  logic [LQ_DEPTH-1:0][MSHR_ID_W-1:0] mshr_q;
  logic [LQ_DEPTH-1:0][LSQ_IDX_W-1:0] block_q;

  // ==========================================================================
  // OCCUPANCY
  // ==========================================================================
  logic [LSQ_IDX_W:0] count;
  lq_vec_t            live;
  lq_vec_t            allocated;

  assign count = lsq_dist(tail_q, head_q);

  // Live entries lie from the head up to the tail, compared by index rather
  // than through the count, which kept a subtractor in front of the picks. A
  // count above the depth marks every entry live, as the count compare does.
  always_comb begin
    logic same_wrap;
    logic in_order;
    same_wrap = (head_q.wrap == tail_q.wrap);
    in_order  = same_wrap ? (tail_q.idx >= head_q.idx) : (tail_q.idx <= head_q.idx);
    for (int i = 0; i < LQ_DEPTH; i++) begin
      logic from_head;
      logic before_tail;
      from_head   = (LSQ_IDX_W'(i) >= head_q.idx);
      before_tail = (LSQ_IDX_W'(i) < tail_q.idx);
      if (!in_order) begin
        live[i] = 1'b1;
      end else if (same_wrap) begin
        live[i] = from_head && before_tail;
      end else begin
        live[i] = from_head || before_tail;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      logic [LSQ_IDX_W:0] pos;
      pos          = {1'b0, queue_pos(LSQ_IDX_W'(i), head_q.idx)};
      allocated[i] = alloc_i && (pos >= count) && (pos < count + {3'b000, alloc_count_i});
    end
  end

  // ==========================================================================
  // POINTERS
  // ==========================================================================
  lsq_id_t            head_next;
  lsq_id_t            tail_next;

  always_comb begin
    head_next = head_q;
    if (gct_complete_i.valid) begin
      head_next = lsq_add(head_q, (LSQ_IDX_W + 1)'(gct_complete_i.n_loads));
    end

    tail_next = tail_q;
    if (gct_flush_i.valid) begin
      tail_next = head_next;
    end else if (fxu_redirect_i.valid) begin
      tail_next = fxu_redirect_i.lq_id;
    end else if (alloc_i) begin
      tail_next = lsq_add(tail_q, (LSQ_IDX_W + 1)'(alloc_count_i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      free_q <= (LSQ_IDX_W + 1)'(LQ_DEPTH);
    end else begin
      head_q <= head_next;
      tail_q <= tail_next;
      free_q <= (LSQ_IDX_W + 1)'(LQ_DEPTH) - lsq_dist(tail_next, head_next);
    end
  end

  assign lq_free_o = free_q;
  assign lq_tail_o = tail_q;

  // ==========================================================================
  // ENTRY INFORMATION
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (map_rename_i.valid) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (map_rename_i.uop[s].uop.valid && (map_rename_i.uop[s].uop.fu == FU_LD)) begin
          info_q[map_rename_i.uop[s].lq_id.idx] <= '{
              gct: map_rename_i.uop[s].gct,
              slot: map_rename_i.uop[s].slot,
              op: map_rename_i.uop[s].uop.op,
              size: map_rename_i.uop[s].uop.size,
              sign: map_rename_i.uop[s].uop.sign,
              dst_valid: map_rename_i.uop[s].uop.dst_valid,
              is_fp: map_rename_i.uop[s].uop.dst.is_fp,
              pdst: map_rename_i.uop[s].pdst,
              lq_id: map_rename_i.uop[s].lq_id,
              sq_id: map_rename_i.uop[s].sq_id,
              dep_index: dep_index_i[s]
          };
        end
      end
    end
  end

  // Addresses
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      if (addr_i[p].valid) begin
        vaddr_q[addr_i[p].idx] <= addr_i[p].vaddr;
        mask_q[addr_i[p].idx]  <= addr_i[p].mask;
        hash_q[addr_i[p].idx]  <= addr_i[p].hash;
      end
      if (page_i[p].valid) begin
        ppn_q[page_i[p].idx] <= page_i[p].ppn;
        ctx_q[page_i[p].idx] <= page_i[p].ctx;
      end
      if (outcome_i[p].valid) begin
        mshr_q[outcome_i[p].idx]  <= outcome_i[p].mshr;
        block_q[outcome_i[p].idx] <= outcome_i[p].block_idx;
      end
    end
  end

  // ==========================================================================
  // SEARCHES
  // ==========================================================================
  // An entry matches when its recorded bytes overlap; an unknown page counts
  // as a match, which only costs a flush that was not needed.
  // verilator lint_off UNUSEDSIGNAL
  // The search id is used by the age test, not here
  function automatic logic overlaps(logic [LSQ_IDX_W-1:0] i, lq_search_t search);
    return addr_valid_q[i]
           && (vaddr_q[i][3 +: DW_ADDR_W] == search.dw)
           && |(mask_q[i] & search.mask)
           && (!ppn_valid_q[i] || (ppn_q[i] == search.ppn));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Entry i lies at or after from_id counted from the head. The indexes are
  // compared directly to keep a subtractor off the search, and a distance
  // from the head above the depth matches nothing, as the count compare did.
  function automatic logic younger_from(logic [LSQ_IDX_W-1:0] i, lsq_id_t from_id);
    logic same_wrap;
    same_wrap = (from_id.wrap == head_q.wrap);
    if (same_wrap && (from_id.idx >= head_q.idx)) begin
      return (i >= from_id.idx) || (i < head_q.idx);
    end else if (!same_wrap && (from_id.idx <= head_q.idx)) begin
      return (i >= from_id.idx) && (i < head_q.idx);
    end
    return 1'b0;
  endfunction

  // A load rejected in A3 has returned no data, so no store needs to flush
  // it. Its exposed bit falls only at the end of A3, so the STA search skips
  // it in that cycle, and the hits of the search one cycle earlier are
  // checked again in the STA's A3 to catch a load that was in A2 beside it.
  lq_vec_t                    rejecting;
  lq_vec_t [NUM_LS_PIPES-1:0] sta_vec;
  lq_vec_t [NUM_LS_PIPES-1:0] sta_vec_q;

  always_comb begin
    rejecting = '0;
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      if (outcome_i[p].valid && !outcome_i[p].done) begin
        rejecting[outcome_i[p].idx] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      lq_vec_t load_vec;
      for (int i = 0; i < LQ_DEPTH; i++) begin
        sta_vec[p][i] = live[i] && exposed_q[i] && !rejecting[i]
                      && younger_from(LSQ_IDX_W'(i), sta_search_i[p].from_id)
                      && overlaps(LSQ_IDX_W'(i), sta_search_i[p]);
        load_vec[i] = live[i] && exposed_q[i] && marked_q[i]
                      && younger_from(LSQ_IDX_W'(i), load_search_i[p].from_id)
                      && overlaps(LSQ_IDX_W'(i), load_search_i[p]);
      end
      sta_hit_o[p].hit        = |sta_vec[p];
      sta_hit_o[p].idx        = first_from(sta_vec[p], sta_search_i[p].from_id.idx);
      sta_hit_o[p].gct        = info_q[sta_hit_o[p].idx].gct;
      sta_hit_o[p].dep_index  = info_q[sta_hit_o[p].idx].dep_index;
      load_hit_o[p].hit       = |load_vec;
      load_hit_o[p].idx       = first_from(load_vec, load_search_i[p].from_id.idx);
      load_hit_o[p].gct       = info_q[load_hit_o[p].idx].gct;
      load_hit_o[p].dep_index = info_q[load_hit_o[p].idx].dep_index;
      sta_cancel_o[p]         = (sta_vec_q[p] & ~rejecting) == '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sta_vec_q <= '0;
    end else begin
      sta_vec_q <= sta_vec;
    end
  end

  // ==========================================================================
  // WAKE CONDITIONS
  // ==========================================================================
  lq_vec_t wake;
  lq_vec_t line_hit;

  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      logic event_fill;
      event_fill = dcu_event_i.valid && dcu_event_i.mshr_valid && (dcu_event_i.mshr == mshr_q[i]);
      case (reason_q[i])
        REJ_MISS:           wake[i] = event_fill;
        REJ_TLB_MISS:       wake[i] = mmu_fill_i;
        REJ_DATA_NOT_READY: wake[i] = sq_data_valid_i[block_q[i]];
        REJ_STORE_ADDRESS:  wake[i] = !lsq_before(sq_noaddr_id_i, info_q[i].sq_id, sq_head_i);
        REJ_HEAD:           wake[i] = 1'b0;
        default:            wake[i] = 1'b1;
      endcase

      // A refill names only the new line, so it marks every other line of
      // its set, one of which it evicted
      line_hit[i] = dcu_event_i.valid && addr_valid_q[i]
                    && (vaddr_q[i][11:LINE_OFF_W] == dcu_event_i.line[11:LINE_OFF_W])
                    && (((dcu_event_i.kind == LINE_INVAL)
                         && (!ppn_valid_q[i] || (ppn_q[i] == dcu_event_i.line[PADDR_W-1:12])))
                        || ((dcu_event_i.kind == LINE_FILL) && !dcu_event_i.err
                            && ppn_valid_q[i] && (ppn_q[i] != dcu_event_i.line[PADDR_W-1:12])));
    end
  end

  // ==========================================================================
  // RECYCLE SELECT
  // ==========================================================================
  typedef struct packed {
    logic                 valid;
    logic [LSQ_IDX_W-1:0] idx;
  } recycle_slot_t;

  lq_vec_t                              ready;
  lq_vec_t [NUM_LS_PIPES-1:0]           picked;
  recycle_slot_t [NUM_LS_PIPES-1:0]     pick;
  recycle_slot_t [NUM_LS_PIPES-1:0]     is_q;
  recycle_slot_t [NUM_LS_PIPES-1:0]     rf_q;
  recycle_slot_t [NUM_LS_PIPES-1:0]     a0_q;
  logic                                 flushing;

  // The head unit announces a result on pipe 0 in the cycle after a hold
  assign flushing = gct_flush_i.valid || fxu_redirect_i.valid || hold_i;

  // Two loads whose hashes meet in the set predictor can retrain it against
  // each other forever, so one set-mispredicted load is recycled at a time.
  lq_vec_t setpred;
  lq_vec_t setpred_ready;
  lq_vec_t other_ready;
  logic    setpred_busy;

  always_comb begin
    setpred_busy = 1'b0;
    for (int i = 0; i < LQ_DEPTH; i++) begin
      setpred[i]     = (reason_q[i] == REJ_SET_MISPREDICT);
      other_ready[i] = live[i] && (state_q[i] == LQ_READY) && !setpred[i];
      setpred_busy   = setpred_busy || (live[i] && setpred[i] && (state_q[i] == LQ_RECYCLE));
    end
    for (int i = 0; i < LQ_DEPTH; i++) begin
      setpred_ready[i] = live[i] && (state_q[i] == LQ_READY) && setpred[i] && !setpred_busy;
    end
  end

  // The two oldest ready loads are found side by side rather than one after
  // the other. Each entry counts, up to two, the ready loads between the
  // head and itself, and the first set-mispredicted load counts as one of
  // them whenever any of those lies in that stretch.
  function automatic lq_vec_t below_entry(int unsigned entry);
    return lq_vec_t'((lq_vec_t'(1) << entry) - 1'b1);
  endfunction

  always_comb begin
    lq_vec_t from_head;
    lq_vec_t upper;
    lq_vec_t upper_one;
    lq_vec_t all_one;
    lq_vec_t setpred_upper;
    logic    upper_any;
    logic    upper_two;
    logic    setpred_upper_any;

    for (int i = 0; i < LQ_DEPTH; i++) begin
      from_head[i] = (LSQ_IDX_W'(i) >= head_q.idx);
    end
    upper         = other_ready & from_head;
    setpred_upper = setpred_ready & from_head;

    // At least one ready load below each entry, from the head and from 0
    for (int i = 0; i < LQ_DEPTH; i++) begin
      upper_one[i] = |(upper & below_entry(i));
      all_one[i]   = |(other_ready & below_entry(i));
    end
    upper_any         = |upper;
    upper_two         = |(upper & upper_one);
    setpred_upper_any = |setpred_upper;

    for (int i = 0; i < LQ_DEPTH; i++) begin
      logic one;
      logic two;
      logic setpred_before;
      if (from_head[i]) begin
        one            = upper_one[i];
        two            = |(upper & upper_one & below_entry(i));
        setpred_before = |(setpred_upper & below_entry(i));
      end else begin
        one            = upper_any || all_one[i];
        two            = upper_two || (|(other_ready & all_one & below_entry(i)))
                         || (upper_any && all_one[i]);
        setpred_before = setpred_upper_any || (|(setpred_ready & below_entry(i)));
      end
      two          = two || (one && setpred_before);
      one          = one || setpred_before;
      ready[i]     = other_ready[i] || (setpred_ready[i] && !setpred_before);
      picked[0][i] = ready[i] && !one;
      picked[1][i] = ready[i] && one && !two;
    end

    pick[0].idx   = encode(queue_vec_t'(picked[0]));
    pick[0].valid = |ready && !flushing;
    pick[1].idx   = encode(queue_vec_t'(picked[1]));
    pick[1].valid = |picked[1] && !flushing && !walk_claim_i;
  end

  // A redirect may remove the entry between IS and A0, so A0 checks again
  function automatic logic recycle_killed(logic [LSQ_IDX_W-1:0] idx);
    return gct_flush_i.valid ||
        (fxu_redirect_i.valid && !lsq_before(info_q[idx].lq_id, fxu_redirect_i.lq_id, head_q));
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      is_q <= '0;
      rf_q <= '0;
      a0_q <= '0;
    end else begin
      for (int p = 0; p < NUM_LS_PIPES; p++) begin
        is_q[p]       <= pick[p];
        rf_q[p]       <= is_q[p];
        rf_q[p].valid <= is_q[p].valid && !recycle_killed(is_q[p].idx);
        a0_q[p]       <= rf_q[p];
        a0_q[p].valid <= rf_q[p].valid && !recycle_killed(rf_q[p].idx);
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      // verilator lint_off UNUSEDSIGNAL
      // The predictor index stays in the queue
      lq_info_t entry;
      // verilator lint_on UNUSEDSIGNAL
      entry                      = info_q[is_q[p].idx];
      recycle_o[p].valid         = is_q[p].valid;
      recycle_o[p].dst_valid     = entry.dst_valid;
      recycle_o[p].is_fp         = entry.is_fp;
      recycle_o[p].pdst          = entry.pdst;

      entry                      = info_q[a0_q[p].idx];
      recycle_op_o[p]            = '0;
      recycle_op_o[p].valid      = a0_q[p].valid && live[a0_q[p].idx]
                                   && (state_q[a0_q[p].idx] == LQ_RECYCLE);
      recycle_op_o[p].load       = 1'b1;
      recycle_op_o[p].recycled   = 1'b1;
      recycle_op_o[p].gct        = entry.gct;
      recycle_op_o[p].slot       = entry.slot;
      recycle_op_o[p].op         = entry.op;
      recycle_op_o[p].size       = entry.size;
      recycle_op_o[p].sign       = entry.sign;
      recycle_op_o[p].dst_valid  = entry.dst_valid;
      recycle_op_o[p].is_fp      = entry.is_fp;
      recycle_op_o[p].pdst       = entry.pdst;
      recycle_op_o[p].lq_id      = entry.lq_id;
      recycle_op_o[p].sq_id      = entry.sq_id;
      recycle_op_o[p].fill_err   = fill_err_q[a0_q[p].idx];
      recycle_op_o[p].ctx        = ctx_q[a0_q[p].idx];
      recycle_vaddr_o[p]         = vaddr_q[a0_q[p].idx];
      recycle_hash_o[p]          = hash_q[a0_q[p].idx];
    end
  end

  // ==========================================================================
  // ENTRY STATE
  // ==========================================================================
  // Loads of the renamed group
  logic [SLOTS-1:0] rename_load;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      rename_load[s] = map_rename_i.valid && map_rename_i.uop[s].uop.valid
                       && (map_rename_i.uop[s].uop.fu == FU_LD);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flagged_q    <= '0;
      alone_q      <= '0;
      addr_valid_q <= '0;
      ppn_valid_q  <= '0;
      exposed_q    <= '0;
      marked_q     <= '0;
      fill_err_q   <= '0;
      state_q      <= {LQ_DEPTH{LQ_PENDING}};
      reason_q     <= {LQ_DEPTH{REJ_NONE}};
    end else begin
      for (int i = 0; i < LQ_DEPTH; i++) begin
        // Wait to ready
        if ((state_q[i] == LQ_WAIT) && wake[i]) begin
          state_q[i] <= LQ_READY;
          if ((reason_q[i] == REJ_MISS) && dcu_event_i.err) begin
            fill_err_q[i] <= 1'b1;
          end
        end

        // Invalidation marks
        if (line_hit[i]) begin
          marked_q[i] <= 1'b1;
        end

        // Recycle picked
        for (int p = 0; p < NUM_LS_PIPES; p++) begin
          if (pick[p].valid && picked[p][i]) begin
            state_q[i] <= LQ_RECYCLE;
          end
        end

        // Pipe records
        for (int p = 0; p < NUM_LS_PIPES; p++) begin
          if (addr_i[p].valid && (addr_i[p].idx == LSQ_IDX_W'(i))) begin
            addr_valid_q[i] <= 1'b1;
            ppn_valid_q[i]  <= 1'b0;
            exposed_q[i]    <= addr_i[p].expose;
            marked_q[i]     <= 1'b0;
          end
          if (page_i[p].valid && (page_i[p].idx == LSQ_IDX_W'(i))) begin
            ppn_valid_q[i] <= 1'b1;
          end
          if (outcome_i[p].valid && (outcome_i[p].idx == LSQ_IDX_W'(i))) begin
            if (outcome_i[p].done) begin
              state_q[i] <= LQ_DONE;
            end else begin
              state_q[i]    <= outcome_i[p].ready_now ? LQ_READY : LQ_WAIT;
              reason_q[i]   <= outcome_i[p].reason;
              exposed_q[i]  <= 1'b0;
              fill_err_q[i] <= outcome_i[p].fill_err;
            end
          end
        end

        // Dispatch
        if (allocated[i]) begin
          addr_valid_q[i] <= 1'b0;
          ppn_valid_q[i]  <= 1'b0;
          exposed_q[i]    <= 1'b0;
          marked_q[i]     <= 1'b0;
          fill_err_q[i]   <= 1'b0;
          state_q[i]      <= LQ_PENDING;
          reason_q[i]     <= REJ_NONE;
        end
      end

      for (int s = 0; s < SLOTS; s++) begin
        if (rename_load[s]) begin
          flagged_q[map_rename_i.uop[s].lq_id.idx] <= dep_flagged_i[s];
          alone_q[map_rename_i.uop[s].lq_id.idx]   <= rename_alone_i;
        end
      end
    end
  end

  assign flagged_o = flagged_q;
  assign alone_o   = alone_q;
  assign lq_head_o = head_q;

  // ==========================================================================
  // HEAD OP
  // ==========================================================================
  // An LR or I/O load at the GCT head is the oldest load in flight
  logic [LSQ_IDX_W-1:0] head_idx;

  assign head_idx = head_q.idx;

  always_comb begin
    head_entry_o           = '0;
    head_entry_o.valid     = (count != '0) && (state_q[head_idx] == LQ_WAIT)
                             && (reason_q[head_idx] == REJ_HEAD);
    head_entry_o.gct       = info_q[head_idx].gct;
    head_entry_o.slot      = info_q[head_idx].slot;
    head_entry_o.op        = info_q[head_idx].op;
    head_entry_o.size      = info_q[head_idx].size;
    head_entry_o.sign      = info_q[head_idx].sign;
    head_entry_o.dst_valid = info_q[head_idx].dst_valid;
    head_entry_o.pdst      = info_q[head_idx].pdst;
    head_entry_o.lq_id     = info_q[head_idx].lq_id;
    head_entry_o.sq_id     = info_q[head_idx].sq_id;
    head_entry_o.vaddr     = vaddr_q[head_idx];
    head_entry_o.paddr     = {ppn_q[head_idx], vaddr_q[head_idx][OFFSET_W-1:0]};
    head_entry_o.ctx       = ctx_q[head_idx];
  end

endmodule

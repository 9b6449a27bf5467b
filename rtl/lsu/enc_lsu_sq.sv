// Store queue: store addresses and data, byte forwarding, commit and drain.
module enc_lsu_sq
  import enc_pkg::*;
  import enc_lsu_pkg::*;
(
  input  logic                                  clk_i,
  input  logic                                  rst_ni,

  // FLUSH AND COMPLETION
  // verilator lint_off UNUSEDSIGNAL
  // Shared structs carry fields this module does not read
  input  flush_t                                gct_flush_i,
  input  redirect_t                             fxu_redirect_i,
  input  complete_t                             gct_complete_i,
  // verilator lint_on UNUSEDSIGNAL

  // ALLOCATION
  input  logic                                  alloc_i,
  input  logic [1:0]                            alloc_count_i,
  // verilator lint_off UNUSEDSIGNAL
  // Only the store-address ops are recorded
  input  ren_group_t                            map_rename_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                                  rename_alone_i,
  output logic [LSQ_IDX_W:0]                    sq_free_o,
  output lsq_id_t                               sq_tail_o,
  output logic                                  sq_empty_o,

  // RECORDS AND DATA
  // verilator lint_off UNUSEDSIGNAL
  // Shared structs carry fields this module does not read
  input  addr_rec_t [NUM_LS_PIPES-1:0]          addr_i,
  input  page_rec_t [NUM_LS_PIPES-1:0]          page_i,
  // verilator lint_on UNUSEDSIGNAL
  input  std_t      [NUM_FX_PIPES:0]            std_i,
  input  line_event_t                           dcu_event_i,
  input  sta_own_t  [NUM_LS_PIPES-1:0]          sta_own_i,

  // FORWARDING
  input  logic      [NUM_LS_PIPES-1:0]          fwd_req_i,
  input  lsq_id_t   [NUM_LS_PIPES-1:0]          fwd_sq_id_i,
  input  logic      [NUM_LS_PIPES-1:0][DW_ADDR_W-1:0] fwd_dw_i,
  input  byte_mask_t [NUM_LS_PIPES-1:0]         fwd_mask_i,
  output sq_vec_t   [NUM_LS_PIPES-1:0][DW_BYTES-1:0]  fwd_cand_o,
  input  sq_vec_t   [NUM_LS_PIPES-1:0][DW_BYTES-1:0]  fwd_cand_a2_i,
  input  lsq_id_t   [NUM_LS_PIPES-1:0]          fwd_sq_id_a2_i,
  input  logic      [NUM_LS_PIPES-1:0][PPN_W-1:0] fwd_ppn_i,
  output fwd_t      [NUM_LS_PIPES-1:0]          fwd_o,
  output lsq_id_t                               noaddr_id_o,
  output sq_vec_t                               data_valid_o,
  output lsq_id_t                               sq_head_o,
  output sq_vec_t                               alone_o,

  // HEAD OP
  output head_entry_t                           head_entry_o,
  output logic      [NUM_LS_PIPES-1:0]          head_lost_o,
  output logic                                  drained_o,

  // DRAIN
  output drain_t                                drain_o,
  input  logic                                  drain_ready_i,
  output own_req_t                              own_o,
  input  logic                                  own_ready_i,

  // LATE STORE FAULT
  output finish_t                               fault_o,
  input  logic                                  fault_taken_i,
  output sq_replay_t                            replay_o
);

  // ==========================================================================
  // STATE
  // ==========================================================================
  // Entries stay visible to forwarding for two cycles after they drain, so
  // a load whose array read missed the drain write still finds the bytes.
  lsq_id_t                            release_q;
  lsq_id_t                            head_d1_q;
  lsq_id_t                            head_q;
  lsq_id_t                            commit_q;
  lsq_id_t                            tail_q;
  logic [LSQ_IDX_W:0]                 free_q;
  logic [LSQ_IDX_W:0]                 count_q;
  logic [SQ_DEPTH-1:0][OFFSET_W-1:0]  offset_q;
  byte_mask_t [SQ_DEPTH-1:0]          mask_q;
  logic [SQ_DEPTH-1:0][PPN_W-1:0]     ppn_q;
  xlen_t [SQ_DEPTH-1:0]               data_q;
  logic [SQ_DEPTH-1:0][DC_WAY_W-1:0]  way_q;
  sq_vec_t                            addr_valid_q;
  sq_vec_t                            ppn_valid_q;
  sq_vec_t                            data_valid_q;
  sq_vec_t                            way_valid_q;
  sq_vec_t                            owned_q;
  sq_vec_t                            head_op_q;      // SC, AMO or I/O store, never drained
  sq_vec_t                            alone_q;
  sq_info_t [SQ_DEPTH-1:0]            info_q;
  logic                               own_pending_q;
  logic                               own_asked_q;    // taken, its MSHR not yet filled
  logic                               own_hold_q;     // request shown, not yet taken
  logic [URGENT_CNT_W-1:0]            refused_q;
  logic                               head_vpn_valid_q;
  logic [LSQ_IDX_W-1:0]               head_vpn_idx_q;
  logic [VADDR_W-1:OFFSET_W]          head_vpn_q;     // virtual page of the one head op
  acc_ctx_t                           head_ctx_q;
  logic [NUM_LS_PIPES-1:0]            head_lost_q;
  logic [SQ_DEPTH-1:0][KEPT_VADDR_HI:OFFSET_W] vpn_q;  // virtual page, for a late fault
  sq_vec_t                            virt_q;
  sq_vec_t                            own_wait_q;     // A3 ownership request not yet filled
  logic [SQ_DEPTH-1:0][MSHR_ID_W-1:0] own_mshr_q;
  sq_vec_t                            bus_err_q;      // that request ended with an error
  sq_vec_t                            fault_vec;
  sq_vec_t                            fault_pick;
  logic [LSQ_IDX_W-1:0]               fault_idx;
  sq_vec_t                            fault_sel_q;    // picked store, one-hot
  lsq_id_t                            fault_id_q;
  finish_t                            fault_report;
  finish_t                            fault_report_q;
  logic                               fault_killed;
  logic                               replay_armed_q; // fault reported, store still in flight
  logic                               replay_active_q; // removed by a scalar flush
  lsq_id_t                            replay_id_q;
  logic                               replay_killed;
  logic                               replay_run;

  // ==========================================================================
  // OCCUPANCY
  // ==========================================================================
  logic [LSQ_IDX_W:0] visible_count;
  logic [LSQ_IDX_W:0] live_count;
  logic [LSQ_IDX_W:0] commit_count;
  sq_vec_t            visible;
  sq_vec_t            live;
  sq_vec_t            allocated;
  sq_vec_t            committed;
  lsq_id_t [SQ_DEPTH-1:0] entry_id;

  assign visible_count = lsq_dist(tail_q, release_q);
  assign live_count    = lsq_dist(tail_q, head_q);
  assign commit_count  = lsq_dist(commit_q, head_q);

  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      logic [LSQ_IDX_W:0] pos_release;
      logic [LSQ_IDX_W:0] pos_head;
      pos_release   = {1'b0, queue_pos(LSQ_IDX_W'(i), release_q.idx)};
      pos_head      = {1'b0, queue_pos(LSQ_IDX_W'(i), head_q.idx)};
      visible[i]    = pos_release < visible_count;
      live[i]       = pos_head < live_count;
      committed[i]  = pos_head < commit_count;
      allocated[i]  = alloc_i && (pos_release >= visible_count)
                      && (pos_release < visible_count + {3'b000, alloc_count_i});
      entry_id[i].idx  = LSQ_IDX_W'(i);
      entry_id[i].wrap = (LSQ_IDX_W'(i) >= release_q.idx) ? release_q.wrap : !release_q.wrap;
    end
  end

  // ==========================================================================
  // POINTERS
  // ==========================================================================
  logic    drain_fire;
  logic    head_drop;
  lsq_id_t head_next;
  lsq_id_t commit_next;
  lsq_id_t tail_next;

  always_comb begin
    head_next   = (drain_fire || head_drop) ? lsq_add(head_q, (LSQ_IDX_W + 1)'(1)) : head_q;
    commit_next = commit_q;
    if (gct_complete_i.valid) begin
      commit_next = lsq_add(commit_q, (LSQ_IDX_W + 1)'(gct_complete_i.n_stores));
    end

    tail_next = tail_q;
    if (gct_flush_i.valid) begin
      tail_next = commit_next;
    end else if (fxu_redirect_i.valid) begin
      tail_next = fxu_redirect_i.sq_id;
    end else if (alloc_i) begin
      tail_next = lsq_add(tail_q, (LSQ_IDX_W + 1)'(alloc_count_i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= '0;
      head_d1_q <= '0;
      head_q    <= '0;
      commit_q  <= '0;
      tail_q    <= '0;
      free_q    <= (LSQ_IDX_W + 1)'(SQ_DEPTH);
      count_q   <= '0;
    end else begin
      release_q <= head_d1_q;
      head_d1_q <= head_q;
      head_q    <= head_next;
      commit_q  <= commit_next;
      tail_q    <= tail_next;
      free_q    <= (LSQ_IDX_W + 1)'(SQ_DEPTH) - lsq_dist(tail_next, head_d1_q);
      count_q   <= lsq_dist(tail_next, head_next);
    end
  end

  assign sq_free_o  = free_q;
  assign sq_tail_o  = tail_q;
  assign sq_empty_o = (count_q == '0);

  // ==========================================================================
  // ENTRY FIELDS
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      if (addr_i[p].valid) begin
        offset_q[addr_i[p].idx] <= addr_i[p].vaddr[OFFSET_W-1:0];
      end
      if (page_i[p].valid) begin
        ppn_q[page_i[p].idx]  <= page_i[p].ppn;
        vpn_q[page_i[p].idx]  <= page_i[p].vpn[KEPT_VADDR_HI:OFFSET_W];
        virt_q[page_i[p].idx] <= page_i[p].ctx.virt;
      end
      if (sta_own_i[p].valid) begin
        own_mshr_q[sta_own_i[p].idx] <= sta_own_i[p].mshr;
      end
    end
    for (int d = 0; d <= NUM_FX_PIPES; d++) begin
      if (std_i[d].valid) begin
        data_q[std_i[d].sq_id.idx] <= std_i[d].data;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (map_rename_i.valid) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (map_rename_i.uop[s].uop.valid && (map_rename_i.uop[s].uop.fu == FU_STA)) begin
          info_q[map_rename_i.uop[s].sq_id.idx] <= '{
              gct: map_rename_i.uop[s].gct,
              slot: map_rename_i.uop[s].slot,
              op: map_rename_i.uop[s].uop.op,
              size: map_rename_i.uop[s].uop.size,
              dst_valid: map_rename_i.uop[s].uop.dst_valid,
              pdst: map_rename_i.uop[s].pdst,
              lq_id: map_rename_i.uop[s].lq_id
          };
        end
      end
    end
  end

  // Line events on captured ways and on the stores' lines
  sq_vec_t event_on_way;
  sq_vec_t event_on_line;

  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      event_on_way[i]  = way_valid_q[i]
                         && (dcu_event_i.set == offset_q[i][OFFSET_W-1:LINE_OFF_W])
                         && (dcu_event_i.way == way_q[i]);
      event_on_line[i] = ppn_valid_q[i]
                         && (dcu_event_i.line == {ppn_q[i], offset_q[i][OFFSET_W-1:LINE_OFF_W]});
    end
  end

  function automatic logic owning(mesi_e state);
    return (state == MESI_M) || (state == MESI_E);
  endfunction

  // Oldest store without its page
  sq_vec_t              noaddr_vec;
  logic [LSQ_IDX_W-1:0] noaddr_idx;

  assign noaddr_vec = live & ~ppn_valid_q;
  assign noaddr_idx = first_from(noaddr_vec, head_q.idx);

  // Head-op page
  // Only the fault of a head op needs its virtual address and context, so
  // one register holds them for the single head op allowed in the queue. An STA that
  // finds it held by another live entry, or that has an older store without
  // its page, is not recorded as a head op and is refetched at the head
  // instead. The second rule keeps a younger head op from taking the
  // register ahead of an older one on every refetch.
  logic                    head_vpn_held;
  logic [LSQ_IDX_W-1:0]    pageless_pos;
  logic [NUM_LS_PIPES-1:0] head_claim;
  logic [NUM_LS_PIPES-1:0] head_grant;
  logic [LSQ_IDX_W-1:0]    head_grant_idx;
  logic [VADDR_W-1:OFFSET_W] head_grant_vpn;
  acc_ctx_t                head_grant_ctx;

  assign head_vpn_held = head_vpn_valid_q && live[head_vpn_idx_q];
  assign pageless_pos  = queue_pos(noaddr_idx, head_q.idx);

  always_comb begin
    head_grant_idx = head_vpn_idx_q;
    head_grant_vpn = head_vpn_q;
    head_grant_ctx = head_ctx_q;
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      logic older_pageless;
      older_pageless = (|noaddr_vec) && (pageless_pos < queue_pos(page_i[p].idx, head_q.idx));
      head_claim[p]  = page_i[p].valid && page_i[p].head_op;
      head_grant[p]  = head_claim[p] && !older_pageless
                       && (!head_vpn_held || (head_vpn_idx_q == page_i[p].idx));
      for (int q = 0; q < p; q++) begin
        if (head_grant[q] && (page_i[q].idx != page_i[p].idx)) begin
          head_grant[p] = 1'b0;
        end
      end
    end
    for (int p = NUM_LS_PIPES - 1; p >= 0; p--) begin
      if (head_grant[p]) begin
        head_grant_idx = page_i[p].idx;
        head_grant_vpn = page_i[p].vpn;
        head_grant_ctx = page_i[p].ctx;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_vpn_valid_q <= 1'b0;
      head_vpn_idx_q   <= '0;
      head_lost_q      <= '0;
    end else begin
      head_lost_q <= head_claim & ~head_grant;
      if (|head_grant) begin
        head_vpn_valid_q <= 1'b1;
        head_vpn_idx_q   <= head_grant_idx;
      end else if (!head_vpn_held) begin
        head_vpn_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (|head_grant) begin
      head_vpn_q <= head_grant_vpn;
      head_ctx_q <= head_grant_ctx;
    end
  end

  assign head_lost_o = head_lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_valid_q <= '0;
      ppn_valid_q  <= '0;
      data_valid_q <= '0;
      way_valid_q  <= '0;
      owned_q      <= '0;
      head_op_q    <= '0;
      alone_q      <= '0;
      mask_q       <= '0;
      way_q        <= '0;
      own_wait_q   <= '0;
      bus_err_q    <= '0;
    end else begin
      for (int i = 0; i < SQ_DEPTH; i++) begin
        if (dcu_event_i.valid && live[i]) begin
          case (dcu_event_i.kind)
            // A refill of another line into the way evicts this one
            LINE_FILL: begin
              if (!dcu_event_i.err && event_on_line[i]) begin
                way_valid_q[i] <= 1'b1;
                way_q[i]       <= dcu_event_i.way;
                owned_q[i]     <= owning(dcu_event_i.state);
              end else if (!dcu_event_i.err && event_on_way[i]) begin
                way_valid_q[i] <= 1'b0;
                owned_q[i]     <= 1'b0;
              end
            end
            LINE_INVAL: begin
              if (event_on_way[i]) begin
                way_valid_q[i] <= 1'b0;
                owned_q[i]     <= 1'b0;
              end
            end
            default: begin
              if (event_on_way[i]) begin
                owned_q[i] <= owning(dcu_event_i.state);
              end
            end
          endcase
        end

        for (int p = 0; p < NUM_LS_PIPES; p++) begin
          if (addr_i[p].valid && (addr_i[p].idx == LSQ_IDX_W'(i))) begin
            addr_valid_q[i] <= 1'b1;
            mask_q[i]       <= addr_i[p].mask;
          end
          if (page_i[p].valid && (page_i[p].idx == LSQ_IDX_W'(i))) begin
            ppn_valid_q[i] <= 1'b1;
            way_valid_q[i] <= page_i[p].way_valid;
            way_q[i]       <= page_i[p].way;
            owned_q[i]     <= page_i[p].owned;
            head_op_q[i]   <= head_grant[p];
            if (page_i[p].fault) begin
              mask_q[i] <= '0;
            end
          end
        end

        // Ownership asked in A3. An error that ends its MSHR marks the store.
        if (fault_taken_i && fault_sel_q[i]) begin
          bus_err_q[i] <= 1'b0;
        end
        if (dcu_event_i.valid && dcu_event_i.mshr_valid && own_wait_q[i]
            && (dcu_event_i.mshr == own_mshr_q[i])) begin
          own_wait_q[i] <= 1'b0;
          if (dcu_event_i.err && live[i]) begin
            bus_err_q[i] <= 1'b1;
          end
        end
        for (int p = 0; p < NUM_LS_PIPES; p++) begin
          if (sta_own_i[p].valid && (sta_own_i[p].idx == LSQ_IDX_W'(i))) begin
            own_wait_q[i] <= 1'b1;
          end
        end

        // Store data of a removed store is dropped by its id
        for (int d = 0; d <= NUM_FX_PIPES; d++) begin
          if (std_i[d].valid && (std_i[d].sq_id == entry_id[i]) && visible[i]) begin
            data_valid_q[i] <= 1'b1;
          end
        end

        if (allocated[i]) begin
          addr_valid_q[i] <= 1'b0;
          ppn_valid_q[i]  <= 1'b0;
          data_valid_q[i] <= 1'b0;
          way_valid_q[i]  <= 1'b0;
          owned_q[i]      <= 1'b0;
          head_op_q[i]    <= 1'b0;
          own_wait_q[i]   <= 1'b0;
          bus_err_q[i]    <= 1'b0;
        end
      end

      if (map_rename_i.valid) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (map_rename_i.uop[s].uop.valid && (map_rename_i.uop[s].uop.fu == FU_STA)) begin
            alone_q[map_rename_i.uop[s].sq_id.idx] <= rename_alone_i;
          end
        end
      end
    end
  end

  assign data_valid_o = data_valid_q;
  assign sq_head_o    = head_q;
  assign alone_o      = alone_q;

  // Oldest store without its address, or the tail
  always_comb begin
    if (|noaddr_vec) begin
      noaddr_id_o.idx  = noaddr_idx;
      noaddr_id_o.wrap = (noaddr_idx >= head_q.idx) ? head_q.wrap : !head_q.wrap;
    end else begin
      noaddr_id_o = tail_q;
    end
  end

  // ==========================================================================
  // FORWARDING
  // ==========================================================================
  xlen_t [SQ_DEPTH-1:0] aligned;

  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      aligned[i] = data_q[i] << {offset_q[i][2:0], 3'b000};
    end
  end

  // A1: page-offset compare against older stores
  always_comb begin
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      logic [LSQ_IDX_W:0] older_count;
      older_count = lsq_dist(fwd_sq_id_i[p], release_q);
      for (int i = 0; i < SQ_DEPTH; i++) begin
        logic candidate;
        candidate = fwd_req_i[p] && visible[i] && addr_valid_q[i] &&
            ({1'b0, queue_pos(LSQ_IDX_W'(i), release_q.idx)} < older_count) &&
            (offset_q[i][OFFSET_W-1:3] == fwd_dw_i[p]);
        for (int b = 0; b < DW_BYTES; b++) begin
          fwd_cand_o[p][b][i] = candidate && mask_q[i][b] && fwd_mask_i[p][b];
        end
      end
    end
  end

  // A2: physical page check and youngest older store per byte
  always_comb begin
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      sq_vec_t                    page_ok;
      logic    [DW_BYTES-1:0]     waiting;
      logic    [DW_BYTES-1:0]     last_waiting;
      sq_vec_t [DW_BYTES-1:0]     waiting_at;
      fwd_o[p] = '0;
      for (int i = 0; i < SQ_DEPTH; i++) begin
        page_ok[i] = !ppn_valid_q[i] || (ppn_q[i] == fwd_ppn_i[p]);
      end
      // The youngest store per byte is one-hot, so the data and its flags
      // are AND-OR selects. The highest waiting byte names the store.
      for (int b = 0; b < DW_BYTES; b++) begin
        sq_vec_t select;
        sq_vec_t youngest;
        select   = fwd_cand_a2_i[p][b] & page_ok;
        youngest = last_before_vec(select, fwd_sq_id_a2_i[p].idx);
        fwd_o[p].hit[b] = |select;
        for (int i = 0; i < SQ_DEPTH; i++) begin
          fwd_o[p].data[b*8+:8] = fwd_o[p].data[b*8+:8]
                                  | (youngest[i] ? aligned[i][b*8+:8] : 8'h00);
        end
        waiting[b]      = |(youngest & ~data_valid_q);
        waiting_at[b]   = youngest;
        fwd_o[p].addr_wait = fwd_o[p].addr_wait || (|(youngest & ~ppn_valid_q));
      end
      fwd_o[p].not_ready = |waiting;
      last_waiting       = DW_BYTES'(highest_bit(queue_vec_t'(waiting)));
      for (int b = 0; b < DW_BYTES; b++) begin
        fwd_o[p].block_idx = fwd_o[p].block_idx |
            (last_waiting[b] ? encode(queue_vec_t'(waiting_at[b])) : '0);
      end
    end
  end

  // ==========================================================================
  // DRAIN
  // ==========================================================================
  logic [LSQ_IDX_W-1:0] head_idx;
  logic                 head_committed;
  logic                 head_ready;
  logic                 full;

  logic                 head_line_event;
  logic                 head_fill_event;
  logic                 head_retire;

  assign head_idx        = head_q.idx;
  assign head_line_event = dcu_event_i.valid
                           && (event_on_line[head_idx] || event_on_way[head_idx]);
  assign head_fill_event = dcu_event_i.valid && (dcu_event_i.kind == LINE_FILL)
                           && event_on_line[head_idx];

  // A line event in this cycle may take the way away, so the drain waits
  // A head op has written already when its group completes, so it leaves
  // without a drain
  assign head_committed = (commit_count != '0);
  assign head_retire    = head_committed && head_op_q[head_idx];
  assign head_ready     = head_committed && !head_op_q[head_idx] && data_valid_q[head_idx]
                          && ppn_valid_q[head_idx] && way_valid_q[head_idx] && owned_q[head_idx]
                          && !head_line_event && !own_hold_q;
  assign full           = (visible_count == (LSQ_IDX_W + 1)'(SQ_DEPTH));
  assign drain_fire     = (head_ready && drain_ready_i) || head_retire;

  // A committed store whose ownership request ends with a bus error is
  // discarded, and the D-cache writes the bus error record for it
  assign head_drop = head_committed && !head_op_q[head_idx] && own_asked_q
                     && head_fill_event && dcu_event_i.err;

  always_comb begin
    drain_o        = '0;
    drain_o.valid  = head_ready;
    drain_o.urgent = full || (refused_q >= URGENT_CNT_W'(URGENT_WAIT));
    drain_o.paddr  = {ppn_q[head_idx], offset_q[head_idx][OFFSET_W-1:3], 3'b000};
    drain_o.way    = way_q[head_idx];
    drain_o.mask   = mask_q[head_idx];
    drain_o.data   = aligned[head_idx];
  end

  // Refused drains count up to the urgent threshold
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= '0;
    end else if (!head_ready || drain_ready_i) begin
      refused_q <= '0;
    end else if (refused_q < URGENT_CNT_W'(URGENT_WAIT)) begin
      refused_q <= refused_q + 1'b1;
    end
  end

  // Ownership for the head
  // A request once shown stays up until it is taken, even if the line
  // arrives meanwhile, and the head does not drain under it. No request is
  // shown while a taken one waits for its MSHR, so the fill that ends it,
  // error or not, belongs to the head.
  always_comb begin
    own_o       = '0;
    own_o.valid = own_hold_q
                  || (head_committed && ppn_valid_q[head_idx] && !owned_q[head_idx]
                      && !head_op_q[head_idx] && !own_pending_q && !own_asked_q);
    own_o.paddr = {ppn_q[head_idx], offset_q[head_idx][OFFSET_W-1:LINE_OFF_W], {LINE_OFF_W{1'b0}}};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_hold_q <= 1'b0;
    end else begin
      own_hold_q <= own_o.valid && !own_ready_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_pending_q <= 1'b0;
    end else if (drain_fire || head_line_event) begin
      own_pending_q <= 1'b0;
    end else if (own_o.valid && own_ready_i) begin
      own_pending_q <= 1'b1;
    end
  end

  // A request taken in the cycle of a fill event joined no MSHR that the
  // event ends, so it counts from the next fill on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_asked_q <= 1'b0;
    end else if (drain_fire || head_drop) begin
      own_asked_q <= 1'b0;
    end else if (own_o.valid && own_ready_i) begin
      own_asked_q <= 1'b1;
    end else if (head_fill_event) begin
      own_asked_q <= 1'b0;
    end
  end

  // ==========================================================================
  // LATE STORE FAULT
  // ==========================================================================
  // A store whose A3 ownership request ended with a bus error reports a
  // store access fault for its slot, which finished already, on a finish bus
  // that a pipe leaves idle. The GCT drops the report once the group
  // completes, and the store then stays a completed store.
  // The oldest marked store is picked into a report register and sent in the
  // next cycle while it is still marked, live and not committed. That keeps
  // the search and the entry muxes off the finish buses. A store reported in
  // this cycle is picked once more but no longer marked in the next.
  assign fault_vec  = bus_err_q & live & ~committed;
  assign fault_pick = sq_vec_t'(first_from_vec(lq_vec_t'(fault_vec), head_q.idx));
  assign fault_idx  = encode(queue_vec_t'(fault_pick));

  always_comb begin
    fault_report     = '0;
    fault_report.exc = '{valid: 1'b1, cause: EXC_STORE_ACCESS};
    for (int i = 0; i < SQ_DEPTH; i++) begin
      if (fault_pick[i]) begin
        fault_report.gct       = fault_report.gct | info_q[i].gct;
        fault_report.slot      = fault_report.slot | info_q[i].slot;
        fault_report.tval      = fault_report.tval
                                 | {{(VADDR_W - KEPT_VADDR_HI - 1){vpn_q[i][KEPT_VADDR_HI]}},
                                    vpn_q[i], offset_q[i]};
        fault_report.htrap.gva = fault_report.htrap.gva | virt_q[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_sel_q <= '0;
    end else begin
      fault_sel_q <= fault_pick;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_id_q     <= '0;
      fault_report_q <= '0;
    end else if (|fault_pick) begin
      fault_id_q.idx  <= fault_idx;
      fault_id_q.wrap <= (fault_idx >= head_q.idx) ? head_q.wrap : !head_q.wrap;
      fault_report_q  <= fault_report;
    end
  end

  assign fault_killed = gct_flush_i.valid || (fxu_redirect_i.valid && !lsq_before(
      fault_id_q, fxu_redirect_i.sq_id, head_q
  ));

  always_comb begin
    fault_o       = fault_report_q;
    fault_o.valid = (|(fault_sel_q & fault_vec)) && !fault_killed;
  end

  // Replay
  // A reported store that shares its group reaches its trap through a scalar
  // replay, whose group of one would complete before a second ownership
  // answer. The replay dispatches the same stores from the commit point, so
  // the store comes back with its SQ id and faults in A2. Any other flush, a
  // redirect before it or its completion forgets it.
  assign replay_killed = fxu_redirect_i.valid && !lsq_before(
      replay_id_q, fxu_redirect_i.sq_id, head_q
  );

  always_comb begin
    replay_run = 1'b0;
    for (int p = 0; p < NUM_LS_PIPES; p++) begin
      replay_run = replay_run || (page_i[p].valid && (page_i[p].idx == replay_id_q.idx));
    end
  end

  // The oldest reported store is kept, because a replay faults at the
  // first of them and removes the rest
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_armed_q  <= 1'b0;
      replay_active_q <= 1'b0;
      replay_id_q     <= '0;
    end else if (gct_flush_i.valid) begin
      replay_armed_q  <= 1'b0;
      replay_active_q <= replay_armed_q && (gct_flush_i.kind == FLUSH_SCALAR)
                         && live[replay_id_q.idx] && !committed[replay_id_q.idx];
    end else if (replay_killed) begin
      replay_armed_q  <= 1'b0;
      replay_active_q <= 1'b0;
    end else begin
      if (fault_taken_i && !replay_active_q && (!replay_armed_q || lsq_before(
              fault_id_q, replay_id_q, head_q
          ))) begin
        replay_armed_q <= 1'b1;
        replay_id_q    <= fault_id_q;
      end else if (!live[replay_id_q.idx] || committed[replay_id_q.idx]) begin
        replay_armed_q <= 1'b0;
      end
      if (replay_run) begin
        replay_active_q <= 1'b0;
      end
    end
  end

  always_comb begin
    replay_o       = '0;
    replay_o.valid = replay_active_q;
    replay_o.sq_id = replay_id_q;
  end

  // ==========================================================================
  // HEAD OP
  // ==========================================================================
  // Offered once every older store has drained and the data is in
  always_comb begin
    head_entry_o           = '0;
    head_entry_o.valid     = (live_count != '0) && !head_committed && head_op_q[head_idx]
                             && ppn_valid_q[head_idx] && data_valid_q[head_idx];
    head_entry_o.gct       = info_q[head_idx].gct;
    head_entry_o.slot      = info_q[head_idx].slot;
    head_entry_o.op        = info_q[head_idx].op;
    head_entry_o.size      = info_q[head_idx].size;
    head_entry_o.dst_valid = info_q[head_idx].dst_valid;
    head_entry_o.pdst      = info_q[head_idx].pdst;
    head_entry_o.lq_id     = info_q[head_idx].lq_id;
    head_entry_o.sq_id     = head_q;
    head_entry_o.vaddr     = {head_vpn_q, offset_q[head_idx]};
    head_entry_o.paddr     = {ppn_q[head_idx], offset_q[head_idx]};
    head_entry_o.data      = data_q[head_idx];
    head_entry_o.ctx       = head_ctx_q;
  end

  assign drained_o = (commit_count == '0);

endmodule

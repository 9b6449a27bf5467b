// Instruction fetch unit: I-cache fetch of 16-byte chunks along the FTQ.
module enc_ifu
  import enc_pkg::*;
  import enc_ifu_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic          [XLEN-1:0] boot_addr_i,
  input  csr_state_t               gct_csr_i,
  /* verilator lint_off UNUSEDSIGNAL */  // only the restart address and stop are taken
  input  flush_t                   gct_flush_i,
  input  redirect_t                fxu_redirect_i,
  input  idu_redirect_t            idu_redirect_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  ftq_entry_t               bpu_ifu_ftq_i,
  input  logic                     bpu_ifu_ftq_valid_i,
  output logic                     ifu_bpu_ftq_ready_o,
  input  prefetch_t                bpu_ifu_prefetch_i,
  output fetch_packet_t            ifu_idu_fetch_o,
  output logic                     ifu_idu_fetch_valid_o,
  input  logic                     idu_ifu_fetch_ready_i,
  output itlb_req_t                ifu_mmu_itlb_req_o,
  input  itlb_fill_t               mmu_ifu_itlb_fill_i,
  input  sfence_t                  mmu_ifu_sfence_i,
  output pmp_req_t                 ifu_mmu_pmp_o,
  input  logic [FETCH_GRANULES-1:0] mmu_ifu_pmp_fault_i,
  output iline_req_t               ifu_dcu_iline_o,
  input  logic                     dcu_ifu_iline_ready_i,
  input  iline_resp_t              dcu_ifu_iline_i,
  input  logic                     gct_ifu_fence_i_i,
  output logic                     ifu_gct_fence_i_done_o,
  input  logic                     lsu_gct_sq_empty_i,
  output hyp_trap_t                ifu_gct_fetch_htrap_o
);


  // ==========================================================================
  // REDIRECTS
  // ==========================================================================
  logic   redirect_valid;
  vaddr_t redirect_pc;
  logic   redirect_stop;
  logic   started_q;
  logic   walk_active_q;
  logic   restart;
  vaddr_t restart_pc;
  logic   restart_stop;

  always_comb begin
    redirect_valid = gct_flush_i.valid || fxu_redirect_i.valid || idu_redirect_i.valid;
    redirect_pc    = idu_redirect_i.pc;
    redirect_stop  = idu_redirect_i.stop;
    if (gct_flush_i.valid) begin
      redirect_pc   = gct_flush_i.pc;
      redirect_stop = 1'b0;
    end else if (fxu_redirect_i.valid) begin
      redirect_pc   = fxu_redirect_i.target;
      redirect_stop = 1'b0;
    end
  end

  // The first fetch after the reset walk behaves as a redirect to the boot address
  assign restart      = redirect_valid || (!started_q && !walk_active_q);
  assign restart_pc   = redirect_valid ? redirect_pc : boot_addr_i;
  assign restart_stop = redirect_valid && redirect_stop;

  // ==========================================================================
  // TAG WALK AND FENCE.I
  // ==========================================================================
  fence_state_e fence_state_q;
  ic_set_t      walk_set_q;
  logic         fence_block;
  logic         miss_idle;

  enc_ifu_fence u_fence (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .restart_i    (restart),
    .fence_i_i    (gct_ifu_fence_i_i),
    .sq_empty_i   (lsu_gct_sq_empty_i),
    .miss_idle_i  (miss_idle),
    .started_o    (started_q),
    .walk_active_o(walk_active_q),
    .walk_set_o   (walk_set_q),
    .fence_state_o(fence_state_q),
    .fence_done_o (ifu_gct_fence_i_done_o)
  );

  assign fence_block = (fence_state_q == FENCE_DRAIN) || (fence_state_q == FENCE_WALK);

  // ==========================================================================
  // ENTRY WINDOW
  // ==========================================================================
  window_entry_t                  window_q      [WINDOW_DEPTH];
  logic          [WINDOW_PTR_W:0] write_ptr_q;
  logic          [WINDOW_PTR_W:0] check_ptr_q;
  logic          [WINDOW_PTR_W:0] fetch_ptr_q;
  logic          [WINDOW_PTR_W:0] window_count;
  logic                           window_accept;
  window_entry_t                  arriving;
  logic                           check_known;
  ftq_entry_t                     check_entry;

  assign window_count = write_ptr_q - check_ptr_q;
  // Nothing is taken before the first fetch, because the start clears the window
  assign ifu_bpu_ftq_ready_o = started_q && !restart
      && (window_count != (WINDOW_PTR_W + 1)'(WINDOW_DEPTH));
  assign window_accept = bpu_ifu_ftq_valid_i && ifu_bpu_ftq_ready_o;

  always_comb begin
    arriving.entry     = bpu_ifu_ftq_i;
    arriving.end_chunk = chunk_t'((bpu_ifu_ftq_i.end_pc - 64'd1) >> CHUNK_OFF_W);
  end

  always_ff @(posedge clk_i) begin
    if (window_accept) begin
      window_q[write_ptr_q[WINDOW_PTR_W-1:0]] <= arriving;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
    end else if (restart) begin
      write_ptr_q <= '0;
    end else if (window_accept) begin
      write_ptr_q <= write_ptr_q + 1'b1;
    end
  end

  // Entry at the check pointer, straight from the BPU when the window is empty
  assign check_known = (check_ptr_q != write_ptr_q) || bpu_ifu_ftq_valid_i;
  assign check_entry = (check_ptr_q != write_ptr_q) ? window_q[check_ptr_q[WINDOW_PTR_W-1:0]].entry
                                                     : bpu_ifu_ftq_i;

  // ==========================================================================
  // F0: FETCH ADDRESS
  // ==========================================================================
  vaddr_t        fetch_pc_q;
  logic          stop_q;
  logic          miss_wait_q;
  logic          f1_valid_q;
  logic          f1_move;
  logic          f2_valid_q;
  chunk_t        f1_chunk_q;
  logic [PPN_W-1:0] f1_ppn_q;
  vline_t        f2_vline;
  logic          resteer;
  vaddr_t        expect_pc_q;
  logic          fill_busy;
  logic          tag_fill;
  logic          data_fill;
  window_entry_t fetch_entry;
  logic          fetch_known;
  chunk_t        fetch_chunk;
  logic          fetch_final;
  logic          fetch_past;
  logic          fetch_tail_q;
  logic          tail_pending;
  logic          skip_taken;
  logic          f0_issue;
  logic          f0_want;
  logic          f0_known;
  logic          fault_deliver;
  /* verilator lint_off UNUSEDSIGNAL */  // the arrays are read by chunk
  vaddr_t        f0_pc;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fetch_entry = window_q[fetch_ptr_q[WINDOW_PTR_W-1:0]];
  assign fetch_known = (fetch_ptr_q != write_ptr_q);
  assign fetch_chunk = fetch_pc_q[VADDR_W-1:CHUNK_OFF_W];
  // The fetched bytes can make a taken branch one chunk longer than its
  // entry says. F2 then resteers to that chunk with its tail pending, and
  // F0 fetches it as the entry's last chunk instead of skipping it.
  assign fetch_final = fetch_known && ((fetch_chunk == fetch_entry.end_chunk) || fetch_tail_q);
  assign fetch_past  = fetch_known && (fetch_chunk > fetch_entry.end_chunk) && !fetch_tail_q;

  // Sequential chunks fetched past a taken branch before its entry arrived
  // are already wrong. F2 drops them, and F0 moves on to the target.
  assign skip_taken  = fetch_past && fetch_entry.entry.taken;
  assign fill_busy   = tag_fill || data_fill || walk_active_q;
  assign f0_pc       = restart ? restart_pc : fetch_pc_q;

  always_comb begin
    if (restart) begin
      f0_want = !restart_stop && !fill_busy && !fence_block;
    end else begin
      f0_want = started_q && !resteer && !fault_deliver && !stop_q && !miss_wait_q && !fence_block
                && !fill_busy && (!f1_valid_q || f1_move) && !skip_taken;
    end
  end

  assign f0_issue = f0_want && f0_known;

  // ==========================================================================
  // F0: ITLB
  // ==========================================================================
  // The lookup sits in F0, ahead of the array read, because set bit 12 of
  // the I-cache lies above the page offset and must come from the
  // physical address.
  logic             f0_translate;
  logic [PPN_W-1:0] f0_ppn;
  logic             f0_page_fault;
  logic             f0_no_exec;
  exc_cause_e       f0_cause;
  hyp_trap_t        f0_htrap;
  logic             prefetch_turn;
  vaddr_t           prefetch_lookup;
  vaddr_t           lookup_pc;

  // F0 never issues while it waits for a fill or is stopped, so the
  // prefetcher takes the lookup port then. The select is a register to keep
  // it off the path into the compare.
  assign prefetch_turn = miss_wait_q || stop_q;
  assign lookup_pc     = restart ? restart_pc : (prefetch_turn ? prefetch_lookup : fetch_pc_q);

  enc_ifu_itlb u_itlb (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .gct_csr_i           (gct_csr_i),
    .pc_i                (lookup_pc),
    .translate_o         (f0_translate),
    .known_o             (f0_known),
    .ppn_o               (f0_ppn),
    .fault_o             (f0_page_fault),
    .no_exec_o           (f0_no_exec),
    .cause_o             (f0_cause),
    .htrap_o             (f0_htrap),
    .want_i              (f0_want),
    .clear_i             (restart),
    .ifu_mmu_itlb_req_o  (ifu_mmu_itlb_req_o),
    .mmu_ifu_itlb_fill_i (mmu_ifu_itlb_fill_i),
    .mmu_ifu_sfence_i    (mmu_ifu_sfence_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q <= 1'b0;
    end else if (restart) begin
      stop_q <= restart_stop;
    end else if (fault_deliver) begin
      stop_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_pc_q  <= '0;
      fetch_ptr_q <= '0;
    end else if (restart) begin
      fetch_pc_q  <= f0_issue ? {restart_pc[VADDR_W-1:CHUNK_OFF_W] + 1'b1, CHUNK_OFF_W'(0)}
                              : restart_pc;
      fetch_ptr_q <= '0;
    end else if (resteer) begin
      fetch_pc_q  <= expect_pc_q;
      fetch_ptr_q <= check_ptr_q;
    end else if (skip_taken) begin
      fetch_pc_q  <= fetch_entry.entry.target;
      fetch_ptr_q <= fetch_ptr_q + 1'b1;
    end else if (f0_issue) begin
      fetch_pc_q <= {fetch_chunk + 1'b1, CHUNK_OFF_W'(0)};
      if (fetch_final || fetch_past) begin
        fetch_ptr_q <= fetch_ptr_q + 1'b1;
      end
      if (fetch_final && fetch_entry.entry.taken) begin
        fetch_pc_q <= fetch_entry.entry.target;
      end
    end
  end

  // Branch tail to fetch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_tail_q <= 1'b0;
    end else if (restart) begin
      fetch_tail_q <= 1'b0;
    end else if (resteer) begin
      fetch_tail_q <= tail_pending;
    end else if (f0_issue) begin
      fetch_tail_q <= 1'b0;
    end
  end

  // ==========================================================================
  // ARRAYS AND MISS BUFFERS
  // ==========================================================================
  logic                                        tag_write;
  ic_tag_write_t                               tag_write_data;
  ic_tag_write_t                               fill_tag_write;
  ic_data_write_t                              fill_data_write;
  ic_tag_t        [ IC_WAYS-1:0]               array_tag;
  chunk_data_t    [ IC_WAYS-1:0]               array_data;
  logic                                        miss_alloc;
  line_t                                       miss_alloc_line;
  logic           [IC_WAY_W-1:0]               miss_alloc_way;
  logic           [NUM_MISS-1:0]               miss_consume;
  miss_state_e    [NUM_MISS-1:0]               miss_state;
  line_t          [NUM_MISS-1:0]               miss_line;
  logic           [NUM_MISS-1:0][IC_WAY_W-1:0] miss_way;
  logic                                        miss_free;
  logic                                        miss_done;
  logic           [NUM_MISS-1:0]               miss_prefetch;
  logic                                        prefetch_probe;
  logic                                        prefetch_reread;
  logic                                        prefetch_alloc;
  line_t                                       prefetch_line;
  logic           [IC_WAY_W-1:0]               prefetch_way;
  pmp_req_t                                    prefetch_pmp;
  ic_row_t                                     prefetch_row;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the checker and the testbench
  logic                                        prefetch_alloc_next;
  prefetch_drop_t                              prefetch_drop;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    tag_write      = tag_fill || walk_active_q;
    tag_write_data = fill_tag_write;
    if (walk_active_q) begin
      tag_write_data.way   = '1;
      tag_write_data.set   = walk_set_q;
      tag_write_data.value = '0;
    end
  end

  enc_ifu_array u_array (
    .clk_i            (clk_i),
    .read_i           (f0_issue || prefetch_probe || prefetch_reread),
    .read_row_i       (f0_issue ? {f0_ppn[0], f0_pc[11:CHUNK_OFF_W]} : prefetch_row),
    .tag_write_i      (tag_write),
    .tag_write_data_i (tag_write_data),
    .data_write_i     (data_fill),
    .data_write_data_i(fill_data_write),
    .tag_o            (array_tag),
    .data_o           (array_data)
  );

  enc_ifu_miss u_miss (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .alloc_i          (miss_alloc || prefetch_alloc),
    .alloc_line_i     (miss_alloc ? miss_alloc_line : prefetch_line),
    .alloc_way_i      (miss_alloc ? miss_alloc_way : prefetch_way),
    .alloc_prefetch_i (!miss_alloc),
    .kill_prefetch_i  (mmu_ifu_sfence_i.valid || gct_ifu_fence_i_i),
    .clear_errors_i   (restart),
    .consume_i        (miss_consume),
    .state_o          (miss_state),
    .line_o           (miss_line),
    .way_o            (miss_way),
    .prefetch_o       (miss_prefetch),
    .free_o           (miss_free),
    .idle_o           (miss_idle),
    .done_o           (miss_done),
    .iline_o          (ifu_dcu_iline_o),
    .iline_ready_i    (dcu_ifu_iline_ready_i),
    .iline_resp_i     (dcu_ifu_iline_i),
    .tag_write_o      (tag_fill),
    .tag_write_data_o (fill_tag_write),
    .data_write_o     (data_fill),
    .data_write_data_o(fill_data_write)
  );

  // ==========================================================================
  // PREFETCH
  // ==========================================================================
  // Hints and the line after each demand miss are translated and checked
  // like fetch. F0 does not issue in P0, so F1 in P1 is empty or held for
  // the re-read of its row, and the PMP port is free for the prefetch line.
  logic   demand_wait_q;
  vline_t next_line;
  logic   page_valid_q;

  // The translation of the last chunk F0 issued, kept in F1's registers,
  // serves candidates in the same page. A fence or a redirect that issues
  // nothing makes it stale.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_valid_q <= 1'b0;
    end else if (mmu_ifu_sfence_i.valid) begin
      page_valid_q <= 1'b0;
    end else if (f0_issue) begin
      page_valid_q <= f0_translate && !f0_page_fault;
    end else if (restart) begin
      page_valid_q <= 1'b0;
    end
  end

  assign next_line = f2_vline + 1'b1;

  enc_ifu_prefetch u_prefetch (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .hint_i         (bpu_ifu_prefetch_i),
    .next_valid_i   (miss_alloc),
    .next_line_i    (next_line),
    .restart_i      (restart),
    .sfence_i       (mmu_ifu_sfence_i.valid),
    .fence_i        (gct_ifu_fence_i_i || (fence_state_q != FENCE_IDLE)),
    .slot_i         (!f0_issue && !fill_busy),
    .f1_valid_i     (f1_valid_q),
    .f1_move_i      (f1_move),
    .f1_row_i       ({f1_ppn_q[0], f1_chunk_q[11-CHUNK_OFF_W:0]}),
    .turn_i         (prefetch_turn),
    .page_valid_i   (page_valid_q),
    .page_vpn_i     (f1_chunk_q[CHUNK_W-1:12-CHUNK_OFF_W]),
    .page_ppn_i     (f1_ppn_q),
    .lookup_addr_o  (prefetch_lookup),
    .translate_i    (f0_translate),
    .known_i        (f0_known),
    .fault_i        (f0_page_fault),
    .no_exec_i      (f0_no_exec),
    .ppn_i          (f0_ppn),
    .probe_o        (prefetch_probe),
    .reread_o       (prefetch_reread),
    .probe_row_o    (prefetch_row),
    .tag_i          (array_tag),
    .pmp_o          (prefetch_pmp),
    .pmp_fault_i    (mmu_ifu_pmp_fault_i),
    .miss_state_i   (miss_state),
    .miss_line_i    (miss_line),
    .miss_way_i     (miss_way),
    .miss_prefetch_i(miss_prefetch),
    .miss_done_i    (miss_done),
    .demand_alloc_i (miss_alloc),
    .demand_wait_i  (demand_wait_q),
    .alloc_o        (prefetch_alloc),
    .alloc_next_o   (prefetch_alloc_next),
    .alloc_line_o   (prefetch_line),
    .alloc_way_o    (prefetch_way),
    .drop_o         (prefetch_drop)
  );


  // ==========================================================================
  // F1: TAG COMPARE AND WAY SELECT
  // ==========================================================================
  logic                      f1_filled_q;
  logic                      f2_consume;
  line_t                     f1_line;
  logic        [IC_WAYS-1:0] f1_way_hit;
  logic        [IC_WAYS-1:0] f1_way_valid;
  chunk_data_t               f1_data;
  logic                      f1_fault;
  exc_cause_e                f1_cause;

  enc_ifu_f1 u_f1 (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .restart_i      (restart),
    .resteer_i      (resteer),
    .fault_deliver_i(fault_deliver),
    .issue_i        (f0_issue),
    .issue_chunk_i  (f0_pc[VADDR_W-1:CHUNK_OFF_W]),
    .translate_i    (f0_translate),
    .ppn_i          (f0_ppn),
    .page_fault_i   (f0_page_fault),
    .page_cause_i   (f0_cause),
    .miss_done_i    (miss_done),
    .f2_valid_i     (f2_valid_q || prefetch_reread),
    .f2_consume_i   (f2_consume && !prefetch_reread),
    .tag_i          (array_tag),
    .data_i         (array_data),
    .prefetch_pmp_i (prefetch_pmp),
    .pmp_o          (ifu_mmu_pmp_o),
    .valid_o        (f1_valid_q),
    .move_o         (f1_move),
    .filled_o       (f1_filled_q),
    .chunk_o        (f1_chunk_q),
    .ppn_o          (f1_ppn_q),
    .line_o         (f1_line),
    .way_hit_o      (f1_way_hit),
    .way_valid_o    (f1_way_valid),
    .data_o         (f1_data),
    .fault_o        (f1_fault),
    .cause_o        (f1_cause)
  );

  // ==========================================================================
  // F2: CHECK, MISS ALLOCATION AND PACKET
  // ==========================================================================
  logic out_valid_q;

  enc_ifu_f2 u_f2 (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .restart_i        (restart),
    .restart_pc_i     (restart_pc),
    .f1_move_i        (f1_move),
    .f1_chunk_i       (f1_chunk_q),
    .f1_way_hit_i     (f1_way_hit),
    .f1_way_valid_i   (f1_way_valid),
    .f1_fault_i       (f1_fault),
    .f1_cause_i       (f1_cause),
    .f1_line_i        (f1_line),
    .f1_data_i        (f1_data),
    .f1_filled_i      (f1_filled_q),
    .pmp_fault_i      (mmu_ifu_pmp_fault_i),
    .check_known_i    (check_known),
    .check_entry_i    (check_entry),
    .fetch_ready_i    (idu_ifu_fetch_ready_i),
    .miss_state_i     (miss_state),
    .miss_line_i      (miss_line),
    .miss_way_i       (miss_way),
    .miss_free_i      (miss_free),
    .miss_done_i      (miss_done),
    .fence_state_i    (fence_state_q),
    .valid_o          (f2_valid_q),
    .vline_o          (f2_vline),
    .consume_o        (f2_consume),
    .resteer_o        (resteer),
    .fault_deliver_o  (fault_deliver),
    .expect_pc_o      (expect_pc_q),
    .check_ptr_o      (check_ptr_q),
    .tail_pending_o   (tail_pending),
    .miss_alloc_o     (miss_alloc),
    .miss_alloc_line_o(miss_alloc_line),
    .miss_alloc_way_o (miss_alloc_way),
    .miss_consume_o   (miss_consume),
    .miss_wait_o      (miss_wait_q),
    .demand_wait_o    (demand_wait_q),
    .out_valid_o      (out_valid_q),
    .out_o            (ifu_idu_fetch_o)
  );

  assign ifu_idu_fetch_valid_o = out_valid_q && !redirect_valid;

  // ==========================================================================
  // TRAP VALUES OF THE FETCH FAULT
  // ==========================================================================
  // The trap values follow the chunk through F1 and F2 as the fault does.
  // A delivered fault stops fetch until the next redirect, so the register
  // always holds those of the oldest fetch fault in the IDU.
  hyp_trap_t f1_htrap_q;
  hyp_trap_t f2_htrap_q;
  hyp_trap_t fetch_htrap_q;

  always_ff @(posedge clk_i) begin
    if (f0_issue) begin
      f1_htrap_q <= f0_htrap;
    end
    if (f1_move) begin
      f2_htrap_q <= f1_htrap_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_htrap_q <= '0;
    end else if (fault_deliver) begin
      fetch_htrap_q <= f2_htrap_q;
    end
  end

  assign ifu_gct_fetch_htrap_o = fetch_htrap_q;

endmodule

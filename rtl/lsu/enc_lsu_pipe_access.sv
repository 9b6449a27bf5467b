// A2 of a load-store pipe: tag compare, PMP, forwarding select and outcome.
module enc_lsu_pipe_access
  import enc_pkg::*;
  import enc_lsu_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  kill_t                     kill_now_i,

  // A1 STATE
  input  ls_op_t                    a1_op_i,
  input  logic                      a1_live_i,
  input  vaddr_t                    a1_vaddr_i,
  input  byte_mask_t                a1_mask_i,
  input  logic                      a1_misaligned_i,
  input  logic                      a1_stale_i,
  input  logic                      a1_addr_wait_i,

  // MMU AND D-CACHE
  // verilator lint_off UNUSEDSIGNAL
  // The page is enough here, the offset comes from the pipe's adder
  input  tlb_resp_t                 mmu_resp_i,
  // verilator lint_on UNUSEDSIGNAL
  output dc_tag_a2_t                dcu_tag_o,
  // verilator lint_off UNUSEDSIGNAL
  // Shared structs carry fields this module does not read
  input  dc_resp_a2_t               dcu_resp_i,
  input  line_event_t               dcu_event_i,
  // verilator lint_on UNUSEDSIGNAL

  // STORE QUEUE FORWARDING
  input  sq_vec_t [DW_BYTES-1:0]    fwd_cand_i,
  output sq_vec_t [DW_BYTES-1:0]    fwd_cand_a2_o,
  output lsq_id_t                   fwd_sq_id_a2_o,
  output logic [PPN_W-1:0]          fwd_ppn_o,
  // verilator lint_off UNUSEDSIGNAL
  // The data and block index are taken in A3
  input  fwd_t                      fwd_i,
  // verilator lint_on UNUSEDSIGNAL

  // QUEUE RECORDS AND SEARCHES
  input  logic                      sta_retry_room_i,
  input  lq_vec_t                   lq_alone_i,
  input  sq_vec_t                   sq_alone_i,
  input  sq_replay_t                sq_replay_i,
  output page_rec_t                 lq_page_o,
  output page_rec_t                 sq_page_o,
  output lq_search_t                sta_search_o,
  output lq_search_t                load_search_o,

  // A2 STATE AND OUTCOME
  output ls_op_t                    a2_op_o,
  output logic                      a2_live_o,
  output vaddr_t                    a2_vaddr_o,
  output logic [PPN_W-1:0]          a2_ppn_o,
  output logic                      a2_done_o,
  output reject_e                   a2_reason_o,
  output exc_t                      a2_exc_o,
  output hyp_trap_t                 a2_htrap_o,
  output logic                      a2_load_ok_o,
  output logic                      a2_own_req_o
);

  // ==========================================================================
  // A2 TAG COMPARE, PMP AND FORWARDING SELECT
  // ==========================================================================
  ls_op_t                    a2_op_q;
  vaddr_t                    a2_vaddr_q;
  byte_mask_t                a2_mask_q;
  logic                      a2_misaligned_q;
  logic                      a2_stale_q;
  logic                      a2_addr_wait_q;
  sq_vec_t [DW_BYTES-1:0]    a2_cand_q;
  logic                      a2_live;
  logic                      a2_stale;
  logic                      a2_all_forwarded;
  logic [PPN_W-1:0]          a2_ppn;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a2_op_q <= '0;
    end else begin
      a2_op_q       <= a1_op_i;
      a2_op_q.valid <= a1_live_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a1_op_i.valid) begin
      a2_vaddr_q      <= a1_vaddr_i;
      a2_mask_q       <= a1_mask_i;
      a2_misaligned_q <= a1_misaligned_i;
      a2_stale_q      <= a1_stale_i
                         || (dcu_event_i.valid
                             && (dcu_event_i.set == a1_vaddr_i[LINE_OFF_W +: DC_SET_W]));
      a2_cand_q       <= fwd_cand_i;
      a2_addr_wait_q  <= a1_addr_wait_i;
    end
  end

  assign a2_live = a2_op_q.valid && !killed(a2_op_q, kill_now_i);
  // A PTE read carries its physical address
  assign a2_ppn  = a2_op_q.walk ? a2_vaddr_q[PADDR_W-1:12] : mmu_resp_i.paddr[PADDR_W-1:12];

  assign fwd_cand_a2_o  = a2_cand_q;
  assign fwd_sq_id_a2_o = a2_op_q.sq_id;
  assign fwd_ppn_o      = a2_ppn;

  // A line event between the tag read and the queue write spoils the way
  assign a2_stale = a2_stale_q
                    || (dcu_event_i.valid
                        && (dcu_event_i.set == a2_vaddr_q[LINE_OFF_W +: DC_SET_W]));

  assign a2_all_forwarded = ((fwd_i.hit & a2_mask_q) == a2_mask_q) && !fwd_i.not_ready;

  always_comb begin
    dcu_tag_o       = '0;
    dcu_tag_o.valid = a2_op_q.valid && !a2_op_q.result && !a2_misaligned_q;
    dcu_tag_o.tag   = a2_ppn;
  end

  // Outcome of the access
  logic       a2_done;
  reject_e    a2_reason;
  exc_t       a2_exc;
  logic       a2_guest_page;
  logic       a2_sta_ok;
  logic       a2_load_ok;
  logic       a2_own_req;
  logic       a2_head_op;
  logic       a2_alone;

  // Replayed store of a late fault, from registers only
  logic       a2_replay_fault;

  assign a2_replay_fault = sq_replay_i.valid && (sq_replay_i.sq_id == a2_op_q.sq_id)
                           && (a2_op_q.op == op_t'(MEM_STORE));

  assign a2_alone = a2_op_q.load ? lq_alone_i[a2_op_q.lq_id.idx] : sq_alone_i[a2_op_q.sq_id.idx];

  // LR, SC, AMOs and I/O accesses only check their address here. The head
  // unit performs them, and an I/O access that shares its group is replayed
  // alone by a scalar flush before anything is sent.
  always_comb begin
    a2_done       = 1'b1;
    a2_reason     = REJ_NONE;
    a2_exc        = '0;
    a2_guest_page = 1'b0;
    a2_sta_ok     = 1'b0;
    a2_load_ok    = 1'b0;
    a2_own_req    = 1'b0;
    a2_head_op    = 1'b0;

    if (a2_op_q.walk) begin
      if (dcu_resp_i.bank_conflict) begin
        a2_done   = 1'b0;
        a2_reason = REJ_BANK_CONFLICT;
      end else if (!dcu_resp_i.hit) begin
        a2_done   = 1'b0;
        a2_reason = REJ_MISS;
      end else if (dcu_resp_i.set_mispredict) begin
        a2_done   = 1'b0;
        a2_reason = REJ_SET_MISPREDICT;
      end
    end else if (a2_op_q.result) begin
      a2_done = 1'b1;
    end else if (a2_op_q.load) begin
      if (a2_misaligned_q) begin
        a2_exc = '{valid: 1'b1, cause: EXC_LOAD_MISALIGNED};
      end else if (a2_op_q.fill_err) begin
        a2_exc = '{valid: 1'b1, cause: EXC_LOAD_ACCESS};
      end else if (mmu_resp_i.exc.valid) begin
        a2_exc        = mmu_resp_i.exc;
        a2_guest_page = (mmu_resp_i.exc.cause == EXC_LOAD_GUEST_PAGE);
      end else if (mmu_resp_i.miss) begin
        a2_done   = 1'b0;
        a2_reason = REJ_TLB_MISS;
      end else if (mmu_resp_i.io && (a2_op_q.op != op_t'(MEM_LOAD))) begin
        a2_exc = '{valid: 1'b1, cause: EXC_LOAD_ACCESS};
      end else if (mmu_resp_i.io && !a2_alone) begin
        a2_exc = '{valid: 1'b1, cause: EXC_FLUSH_SCALAR};
      end else if (mmu_resp_i.io || (a2_op_q.op != op_t'(MEM_LOAD))) begin
        a2_done   = 1'b0;
        a2_reason = REJ_HEAD;
      end else if (a2_addr_wait_q || fwd_i.addr_wait) begin
        a2_done   = 1'b0;
        a2_reason = REJ_STORE_ADDRESS;
      end else if (fwd_i.not_ready) begin
        a2_done   = 1'b0;
        a2_reason = REJ_DATA_NOT_READY;
      end else if (a2_all_forwarded) begin
        a2_load_ok = 1'b1;
        // A refused access comes back without a hit, so it is not a miss
      end else if (dcu_resp_i.bank_conflict) begin
        a2_done   = 1'b0;
        a2_reason = REJ_BANK_CONFLICT;
      end else if (!dcu_resp_i.hit) begin
        a2_done   = 1'b0;
        a2_reason = REJ_MISS;
      end else if (dcu_resp_i.set_mispredict) begin
        a2_done   = 1'b0;
        a2_reason = REJ_SET_MISPREDICT;
      end else begin
        a2_load_ok = 1'b1;
      end
    end else begin
      if (a2_misaligned_q) begin
        a2_exc = '{valid: 1'b1, cause: EXC_STORE_MISALIGNED};
      end else if (mmu_resp_i.exc.valid) begin
        a2_exc        = mmu_resp_i.exc;
        a2_guest_page = (mmu_resp_i.exc.cause == EXC_STORE_GUEST_PAGE);
      end else if (mmu_resp_i.miss && sta_retry_room_i) begin
        a2_done   = 1'b0;
        a2_reason = REJ_TLB_MISS;
      end else if (mmu_resp_i.miss) begin
        // With the pipe's retry entry taken, the group is refetched at the
        // head, by which time the walk has filled the DTLB
        a2_exc = '{valid: 1'b1, cause: EXC_FLUSH_ORDER};
      end else if (mmu_resp_i.io ? (a2_op_q.op != op_t'(MEM_STORE)) : a2_replay_fault) begin
        // No SC or AMO to the I/O region, and the replayed store of a late
        // fault. The two share one term, to keep the replay off the MMU path.
        a2_exc = '{valid: 1'b1, cause: EXC_STORE_ACCESS};
      end else if (mmu_resp_i.io && !a2_alone) begin
        a2_exc = '{valid: 1'b1, cause: EXC_FLUSH_SCALAR};
      end else if (mmu_resp_i.io || (a2_op_q.op != op_t'(MEM_STORE))) begin
        a2_done    = 1'b0;
        a2_head_op = 1'b1;
      end else begin
        a2_sta_ok  = 1'b1;
        a2_own_req = !(dcu_resp_i.hit
                       && ((dcu_resp_i.state == MESI_M) || (dcu_resp_i.state == MESI_E)));
      end
    end
  end

  // Trap values of a guest-page fault. GVA is added in A3 from the context.
  always_comb begin
    a2_htrap_o           = '0;
    a2_htrap_o.pte_read  = a2_guest_page && mmu_resp_i.htrap.pte_read;
    a2_htrap_o.gpa_shift = a2_guest_page ? mmu_resp_i.htrap.gpa_shift : '0;
  end

  // Page records at the end of A2
  always_comb begin
    lq_page_o           = '0;
    lq_page_o.valid     = a2_live && !a2_op_q.result && a2_op_q.load && !a2_op_q.walk && !a2_misaligned_q;
    lq_page_o.idx       = a2_op_q.lq_id.idx;
    lq_page_o.ppn       = a2_ppn;
    lq_page_o.ctx       = a2_op_q.ctx;

    sq_page_o           = '0;
    sq_page_o.valid     = a2_live && !a2_op_q.result && !a2_op_q.load;
    sq_page_o.idx       = a2_op_q.sq_id.idx;
    sq_page_o.ppn       = a2_ppn;
    sq_page_o.way_valid = a2_sta_ok && dcu_resp_i.hit && !a2_stale;
    sq_page_o.way       = dcu_resp_i.way;
    sq_page_o.owned     = a2_sta_ok && dcu_resp_i.hit && !a2_stale
                          && ((dcu_resp_i.state == MESI_M) || (dcu_resp_i.state == MESI_E));
    sq_page_o.fault     = !a2_sta_ok;
    sq_page_o.head_op   = a2_head_op;
    sq_page_o.vpn       = a2_vaddr_q[VADDR_W-1:OFFSET_W];
    sq_page_o.ctx       = a2_op_q.ctx;
  end

  // Younger loads that read the bytes this store writes
  always_comb begin
    sta_search_o         = '0;
    sta_search_o.valid   = a2_live && a2_sta_ok;
    sta_search_o.from_id = a2_op_q.lq_id;
    sta_search_o.dw      = a2_vaddr_q[3 +: DW_ADDR_W];
    sta_search_o.mask    = a2_mask_q;
    sta_search_o.ppn     = a2_ppn;

    load_search_o         = '0;
    load_search_o.valid   = a2_live && a2_load_ok;
    load_search_o.from_id = lsq_add(a2_op_q.lq_id, (LSQ_IDX_W + 1)'(1));
    load_search_o.dw      = a2_vaddr_q[3 +: DW_ADDR_W];
    load_search_o.mask    = a2_mask_q;
    load_search_o.ppn     = a2_ppn;
  end


  assign a2_op_o      = a2_op_q;
  assign a2_live_o    = a2_live;
  assign a2_vaddr_o   = a2_vaddr_q;
  assign a2_ppn_o     = a2_ppn;
  assign a2_done_o    = a2_done;
  assign a2_reason_o  = a2_reason;
  assign a2_exc_o     = a2_exc;
  assign a2_load_ok_o = a2_load_ok;
  assign a2_own_req_o = a2_own_req;

endmodule

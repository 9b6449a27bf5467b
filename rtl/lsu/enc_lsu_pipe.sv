// One load-store pipe, A0 to A3, for loads and store-address ops.
module enc_lsu_pipe
  import enc_pkg::*;
  import enc_lsu_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,

  // FLUSHES
  // verilator lint_off UNUSEDSIGNAL
  // Shared structs carry fields this module does not read
  input  flush_t                  gct_flush_i,
  input  redirect_t               fxu_redirect_i,

  // ISSUE AND OPERANDS
  input  issue_t                  issue_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                    kill_i,
  input  xlen_t                   base_i,

  // RECYCLED LOAD IN A0
  input  ls_op_t                  recycle_op_i,
  input  vaddr_t                  recycle_vaddr_i,
  input  logic [SETPRED_HASH_W-1:0] recycle_hash_i,
  input  way_hint_t               recycle_way_i,

  // MMU
  output tlb_req_t                mmu_req_o,
  // verilator lint_off UNUSEDSIGNAL
  // The page is enough here, the offset comes from the pipe's adder
  input  tlb_resp_t               mmu_resp_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                    mmu_fill_i,

  // D-CACHE
  output dc_req_a0_t              dcu_req_o,
  output dc_tag_a2_t              dcu_tag_o,
  input  dc_resp_a2_t             dcu_resp_i,
  output dc_miss_req_t            dcu_miss_o,
  input  dc_miss_resp_t           dcu_miss_i,
  // verilator lint_off UNUSEDSIGNAL
  // Shared structs carry fields this module does not read
  input  line_event_t             dcu_event_i,
  // verilator lint_on UNUSEDSIGNAL

  // QUEUE RECORDS
  output addr_rec_t               lq_addr_o,
  output addr_rec_t               sq_addr_o,
  output page_rec_t               lq_page_o,
  output page_rec_t               sq_page_o,
  output outcome_t                outcome_o,
  output walk_outcome_t           walk_outcome_o,
  input  logic                    sta_retry_room_i,
  output sta_retry_t              sta_retry_o,
  input  lq_vec_t                 lq_flagged_i,
  input  lq_vec_t                 lq_alone_i,
  input  sq_vec_t                 sq_alone_i,

  // STORE QUEUE FORWARDING
  output logic                    fwd_req_o,
  output lsq_id_t                 fwd_sq_id_o,
  output logic [DW_ADDR_W-1:0]    fwd_dw_o,
  output byte_mask_t              fwd_mask_o,
  input  sq_vec_t [DW_BYTES-1:0]  fwd_cand_i,
  output sq_vec_t [DW_BYTES-1:0]  fwd_cand_a2_o,
  output lsq_id_t                 fwd_sq_id_a2_o,
  output logic [PPN_W-1:0]        fwd_ppn_o,
  input  fwd_t                    fwd_i,
  input  lsq_id_t                 sq_noaddr_id_i,
  input  lsq_id_t                 lq_head_i,
  input  lsq_id_t                 sq_head_i,

  // LOAD QUEUE SEARCHES
  output lq_search_t              sta_search_o,
  input  lq_hit_t                 sta_hit_i,
  input  logic                    sta_cancel_i,   // every A2 hit rejected in A3
  output lq_search_t              load_search_o,
  input  lq_hit_t                 load_hit_i,

  // HEAD OP RESULT
  input  xlen_t                   head_result_i,
  input  exc_t                    head_exc_i,
  input  logic                    head_lost_i,    // the SQ refused this op's head-op record

  // RESULTS
  output wb_t                     wb_o,
  output finish_t                 finish_o,
  output logic                    reject_o,
  output order_flush_t            order_o,
  output logic                    train_o,
  output logic [DEP_INDEX_W-1:0]  train_index_o
);

  // ==========================================================================
  // KILLS
  // ==========================================================================
  typedef struct packed {
    logic    flush;
    logic    redirect;
    lsq_id_t lq_id;       // first LQ id removed by the redirect
    lsq_id_t sq_id;
    lsq_id_t lq_head;
    lsq_id_t sq_head;
  } kill_t;

  kill_t kill_now;

  assign kill_now = '{
          flush: gct_flush_i.valid,
          redirect: fxu_redirect_i.valid,
          lq_id: fxu_redirect_i.lq_id,
          sq_id: fxu_redirect_i.sq_id,
          lq_head: lq_head_i,
          sq_head: sq_head_i
      };

  // verilator lint_off UNUSEDSIGNAL
  // Only the queue ids decide the age
  function automatic logic killed(ls_op_t op, kill_t kill);
    logic younger;
    if (op.load) begin
      younger = !lsq_before(op.lq_id, kill.lq_id, kill.lq_head);
    end else begin
      younger = !lsq_before(op.sq_id, kill.sq_id, kill.sq_head);
    end
    // A walker's PTE read belongs to no instruction
    return !op.walk && (kill.flush || (kill.redirect && younger));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // RF
  // ==========================================================================
  ls_op_t      rf_op;
  logic        rf_is_mem;

  assign rf_is_mem = (issue_i.rop.uop.fu == FU_LD) || (issue_i.rop.uop.fu == FU_STA);

  always_comb begin
    rf_op           = '0;
    rf_op.valid     = issue_i.valid && !kill_i && rf_is_mem;
    rf_op.load      = (issue_i.rop.uop.fu == FU_LD);
    rf_op.recycled  = 1'b0;
    rf_op.gct       = issue_i.rop.gct;
    rf_op.slot      = issue_i.rop.slot;
    rf_op.op        = issue_i.rop.uop.op;
    rf_op.size      = issue_i.rop.uop.size;
    rf_op.sign      = issue_i.rop.uop.sign;
    rf_op.dst_valid = issue_i.rop.uop.dst_valid;
    rf_op.is_fp     = issue_i.rop.uop.dst.is_fp;
    rf_op.pdst      = issue_i.rop.pdst;
    rf_op.lq_id     = issue_i.rop.lq_id;
    rf_op.sq_id     = issue_i.rop.sq_id;
    rf_op.fill_err  = 1'b0;
    rf_op.result    = 1'b0;
  end

  // ==========================================================================
  // A0 ADDRESS
  // ==========================================================================
  ls_op_t                    a0_op_q;
  logic [31:0]               a0_imm_q;
  ls_op_t                    a0_op;
  vaddr_t                    a0_vaddr;
  logic [SETPRED_HASH_W-1:0] a0_hash;
  logic                      a0_misaligned;
  byte_mask_t                a0_mask;
  logic                      a0_stale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a0_op_q <= '0;
    end else begin
      a0_op_q       <= rf_op;
      a0_op_q.valid <= rf_op.valid && !killed(rf_op, kill_now);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rf_op.valid) begin
      a0_imm_q <= issue_i.rop.uop.imm;
    end
  end

  // Set predictor hash uses base and displacement bits without the carry
  always_comb begin
    if (recycle_op_i.valid) begin
      a0_op    = recycle_op_i;
      a0_vaddr = recycle_vaddr_i;
      a0_hash  = recycle_hash_i;
    end else begin
      a0_op    = a0_op_q;
      a0_vaddr = base_i + {{(XLEN - 32){a0_imm_q[31]}}, a0_imm_q};
      a0_hash  = base_i[LINE_OFF_W +: SETPRED_HASH_W] ^ a0_imm_q[LINE_OFF_W +: SETPRED_HASH_W];
    end
  end

  assign a0_misaligned = misaligned(a0_op.size, a0_vaddr[2:0]);
  assign a0_mask       = size_mask(a0_op.size, a0_vaddr[2:0]);
  assign a0_stale      = dcu_event_i.valid
                         && (dcu_event_i.set == a0_vaddr[LINE_OFF_W +: DC_SET_W]);

  always_comb begin
    mmu_req_o       = '0;
    mmu_req_o.valid = a0_op.valid && !a0_op.result && !a0_op.walk && !a0_misaligned;
    mmu_req_o.vaddr = a0_vaddr;
    mmu_req_o.store = !a0_op.load;
    mmu_req_o.exec  = 1'b0;
    mmu_req_o.size  = a0_op.size;

    dcu_req_o           = '0;
    dcu_req_o.valid     = a0_op.valid && !a0_op.result && !a0_misaligned;
    dcu_req_o.sta       = !a0_op.load;
    dcu_req_o.set       = a0_vaddr[LINE_OFF_W +: DC_SET_W];
    dcu_req_o.bank      = a0_vaddr[3 +: DC_BANK_W];
    dcu_req_o.hash      = a0_hash;
    dcu_req_o.way_valid = recycle_op_i.valid && recycle_way_i.valid;
    dcu_req_o.way       = recycle_way_i.way;
  end

  // ==========================================================================
  // A1 ARRAYS AND PAGE-OFFSET COMPARE
  // ==========================================================================
  ls_op_t                    a1_op_q;
  vaddr_t                    a1_vaddr_q;
  byte_mask_t                a1_mask_q;
  logic [SETPRED_HASH_W-1:0] a1_hash_q;
  logic                      a1_misaligned_q;
  logic                      a1_stale_q;
  logic                      a1_live;
  logic                      a1_record;
  logic                      a1_addr_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a1_op_q <= '0;
    end else begin
      a1_op_q       <= a0_op;
      a1_op_q.valid <= a0_op.valid && !killed(a0_op, kill_now);
    end
  end

  always_ff @(posedge clk_i) begin
    if (a0_op.valid) begin
      a1_vaddr_q      <= a0_vaddr;
      a1_mask_q       <= a0_mask;
      a1_hash_q       <= a0_hash;
      a1_misaligned_q <= a0_misaligned;
      a1_stale_q      <= a0_stale;
    end
  end

  assign a1_live = a1_op_q.valid && !killed(a1_op_q, kill_now);
  assign a1_record = a1_live && !a1_op_q.result;

  // A flagged load that finds an older store without its address will be
  // rejected, so it is not exposed to the stores' searches. Otherwise a
  // store in A2 beside it flushes it again on every replay.
  assign a1_addr_wait = lq_flagged_i[a1_op_q.lq_id.idx]
                        && lsq_before(sq_noaddr_id_i, a1_op_q.sq_id, sq_head_i);

  // Address records; a misaligned store counts as addressed with no bytes
  always_comb begin
    lq_addr_o       = '0;
    lq_addr_o.valid = a1_record && a1_op_q.load && !a1_op_q.walk && !a1_misaligned_q;
    lq_addr_o.idx   = a1_op_q.lq_id.idx;
    lq_addr_o.vaddr = a1_vaddr_q;
    lq_addr_o.mask  = a1_mask_q;
    lq_addr_o.hash  = a1_hash_q;
    lq_addr_o.expose = !a1_addr_wait;

    sq_addr_o       = '0;
    sq_addr_o.valid = a1_record && !a1_op_q.load;
    sq_addr_o.idx   = a1_op_q.sq_id.idx;
    sq_addr_o.vaddr = a1_vaddr_q;
    sq_addr_o.mask  = a1_misaligned_q ? '0 : a1_mask_q;
    sq_addr_o.hash  = a1_hash_q;
    sq_addr_o.expose = 1'b0;
  end

  assign fwd_req_o   = a1_op_q.valid && a1_op_q.load && !a1_op_q.walk && !a1_op_q.result;
  assign fwd_sq_id_o = a1_op_q.sq_id;
  assign fwd_dw_o    = a1_vaddr_q[3 +: DW_ADDR_W];
  assign fwd_mask_o  = a1_mask_q;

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
      a2_op_q       <= a1_op_q;
      a2_op_q.valid <= a1_live;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a1_op_q.valid) begin
      a2_vaddr_q      <= a1_vaddr_q;
      a2_mask_q       <= a1_mask_q;
      a2_misaligned_q <= a1_misaligned_q;
      a2_stale_q      <= a1_stale_q
                         || (dcu_event_i.valid
                             && (dcu_event_i.set == a1_vaddr_q[LINE_OFF_W +: DC_SET_W]));
      a2_cand_q       <= fwd_cand_i;
      a2_addr_wait_q  <= a1_addr_wait;
    end
  end

  assign a2_live = a2_op_q.valid && !killed(a2_op_q, kill_now);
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
  logic       a2_sta_ok;
  logic       a2_load_ok;
  logic       a2_own_req;
  logic       a2_head_op;
  logic       a2_alone;

  assign a2_alone = a2_op_q.load ? lq_alone_i[a2_op_q.lq_id.idx] : sq_alone_i[a2_op_q.sq_id.idx];

  // LR, SC, AMOs and I/O accesses only check their address here. The head
  // unit performs them, and an I/O access that shares its group is replayed
  // alone by a scalar flush before anything is sent.
  always_comb begin
    a2_done    = 1'b1;
    a2_reason  = REJ_NONE;
    a2_exc     = '0;
    a2_sta_ok  = 1'b0;
    a2_load_ok = 1'b0;
    a2_own_req = 1'b0;
    a2_head_op = 1'b0;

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
        a2_exc = mmu_resp_i.exc;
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
        a2_exc = mmu_resp_i.exc;
      end else if (mmu_resp_i.miss && sta_retry_room_i) begin
        a2_done   = 1'b0;
        a2_reason = REJ_TLB_MISS;
      end else if (mmu_resp_i.miss) begin
        // With the pipe's retry entry taken, the group is refetched at the
        // head, by which time the walk has filled the DTLB
        a2_exc = '{valid: 1'b1, cause: EXC_FLUSH_ORDER};
      end else if (mmu_resp_i.io && (a2_op_q.op != op_t'(MEM_STORE))) begin
        // No SC or AMO to the I/O region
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

  // Page records at the end of A2
  always_comb begin
    lq_page_o           = '0;
    lq_page_o.valid     = a2_live && !a2_op_q.result && a2_op_q.load && !a2_op_q.walk && !a2_misaligned_q;
    lq_page_o.idx       = a2_op_q.lq_id.idx;
    lq_page_o.ppn       = a2_ppn;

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

  // ==========================================================================
  // A3 MERGE, ALIGN AND RESULTS
  // ==========================================================================
  ls_op_t                    a3_op_q;
  vaddr_t                    a3_vaddr_q;
  logic                      a3_done_q;
  reject_e                   a3_reason_q;
  exc_t                      a3_exc_q;
  logic                      a3_load_ok_q;
  logic                      a3_own_req_q;
  byte_mask_t                a3_fwd_hit_q;
  logic [DW_BYTES*8-1:0]     a3_fwd_data_q;
  xlen_t                     a3_cache_data_q;
  logic [DC_WAY_W-1:0]       a3_way_q;
  logic [LSQ_IDX_W-1:0]      a3_block_idx_q;
  logic [PPN_W-1:0]          a3_ppn_q;
  // verilator lint_off UNUSEDSIGNAL
  // The hit index is kept for debug; a load-load hit trains nothing
  lq_hit_t                   a3_sta_hit_q;
  lq_hit_t                   a3_load_hit_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                      a3_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a3_op_q       <= '0;
      a3_sta_hit_q  <= '0;
      a3_load_hit_q <= '0;
    end else begin
      a3_op_q           <= a2_op_q;
      a3_op_q.valid     <= a2_live;
      a3_sta_hit_q      <= sta_hit_i;
      a3_sta_hit_q.hit  <= sta_hit_i.hit && sta_search_o.valid;
      a3_load_hit_q     <= load_hit_i;
      a3_load_hit_q.hit <= load_hit_i.hit && load_search_o.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a2_op_q.valid) begin
      a3_vaddr_q      <= a2_vaddr_q;
      a3_done_q       <= a2_done;
      a3_reason_q     <= a2_reason;
      a3_exc_q        <= a2_exc;
      a3_load_ok_q    <= a2_load_ok;
      a3_own_req_q    <= a2_own_req;
      a3_fwd_hit_q    <= fwd_i.hit;
      a3_fwd_data_q   <= fwd_i.data;
      a3_cache_data_q <= dcu_resp_i.data;
      a3_way_q        <= dcu_resp_i.way;
      a3_block_idx_q  <= fwd_i.block_idx;
      a3_ppn_q        <= a2_ppn;
    end
  end

  assign a3_live = a3_op_q.valid && !killed(a3_op_q, kill_now);

  // Merge forwarded bytes over the cache doubleword
  xlen_t a3_merged;
  xlen_t a3_shifted;
  xlen_t a3_result;

  always_comb begin
    for (int b = 0; b < DW_BYTES; b++) begin
      a3_merged[b*8+:8] = a3_fwd_hit_q[b] ? a3_fwd_data_q[b*8+:8] : a3_cache_data_q[b*8+:8];
    end
  end

  assign a3_shifted = a3_merged >> {a3_vaddr_q[2:0], 3'b000};

  always_comb begin
    case (a3_op_q.size)
      SIZE_B:  a3_result = {{(XLEN - 8){a3_op_q.sign && a3_shifted[7]}}, a3_shifted[7:0]};
      SIZE_H:  a3_result = {{(XLEN - 16){a3_op_q.sign && a3_shifted[15]}}, a3_shifted[15:0]};
      SIZE_W: begin
        if (a3_op_q.is_fp) begin
          a3_result = {32'hffff_ffff, a3_shifted[31:0]};
        end else begin
          a3_result = {{(XLEN - 32){a3_op_q.sign && a3_shifted[31]}}, a3_shifted[31:0]};
        end
      end
      default: a3_result = a3_shifted;
    endcase
  end

  // Miss or ownership request
  logic a3_miss_req;

  assign a3_miss_req = a3_live
                       && ((a3_op_q.load && (a3_reason_q == REJ_MISS))
                           || (!a3_op_q.load && a3_own_req_q));

  always_comb begin
    dcu_miss_o       = '0;
    dcu_miss_o.valid = a3_miss_req;
    dcu_miss_o.paddr = {a3_ppn_q, a3_vaddr_q[11:LINE_OFF_W], {LINE_OFF_W{1'b0}}};
    dcu_miss_o.own   = !a3_op_q.load;
  end

  // Load outcome into the LQ
  logic a3_fill_now;

  assign a3_fill_now = dcu_event_i.valid && dcu_event_i.mshr_valid
                       && (dcu_event_i.mshr == dcu_miss_i.mshr);

  always_comb begin
    outcome_o           = '0;
    outcome_o.valid     = a3_live && a3_op_q.load && !a3_op_q.walk && !a3_op_q.result;
    outcome_o.idx       = a3_op_q.lq_id.idx;
    outcome_o.done      = a3_done_q;
    outcome_o.reason    = a3_reason_q;
    outcome_o.mshr      = dcu_miss_i.mshr;
    outcome_o.block_idx = a3_block_idx_q;
    outcome_o.fill_err  = 1'b0;
    case (a3_reason_q)
      REJ_SET_MISPREDICT, REJ_BANK_CONFLICT: outcome_o.ready_now = 1'b1;
      REJ_MISS: begin
        outcome_o.ready_now = !dcu_miss_i.ack || a3_fill_now;
        outcome_o.fill_err  = a3_fill_now && dcu_event_i.err;
      end
      REJ_TLB_MISS: outcome_o.ready_now = mmu_fill_i;
      default: outcome_o.ready_now = 1'b0;
    endcase

    sta_retry_o           = '0;
    sta_retry_o.valid     = a3_live && !a3_op_q.load && !a3_done_q
                            && (a3_reason_q == REJ_TLB_MISS);
    sta_retry_o.ready_now = mmu_fill_i;
    sta_retry_o.op        = a3_op_q;
    sta_retry_o.vaddr     = a3_vaddr_q;

    walk_outcome_o           = '0;
    walk_outcome_o.valid     = a3_live && a3_op_q.walk;
    walk_outcome_o.id        = a3_op_q.walk_id;
    walk_outcome_o.done      = a3_done_q;
    walk_outcome_o.reason    = a3_reason_q;
    walk_outcome_o.ready_now = outcome_o.ready_now;
    walk_outcome_o.mshr      = dcu_miss_i.mshr;
    walk_outcome_o.err       = outcome_o.fill_err;
    walk_outcome_o.data      = a3_cache_data_q;
    walk_outcome_o.way       = a3_way_q;
  end

  // An ordering flush that names the op's own group refetches the op too,
  // so the op does not finish. The GCT marks a slot finished one cycle after
  // its finish but records the flush two cycles after it, so a finish beside
  // the flush would let the group complete before the flush is recorded.
  logic a3_sta_hit;
  logic a3_sta_own_group;
  logic a3_load_own_group;
  logic a3_own_group_flush;

  assign a3_sta_hit         = a3_sta_hit_q.hit && !sta_cancel_i;
  assign a3_sta_own_group   = a3_sta_hit && (a3_sta_hit_q.gct == a3_op_q.gct);
  assign a3_load_own_group  = a3_load_hit_q.hit && (a3_load_hit_q.gct == a3_op_q.gct);
  assign a3_own_group_flush = a3_sta_own_group || a3_load_own_group;

  // Write back, finish and reject
  always_comb begin
    wb_o       = '0;
    wb_o.valid = a3_live && a3_op_q.dst_valid
                 && (a3_op_q.result || (a3_op_q.load && a3_load_ok_q));
    wb_o.is_fp = a3_op_q.is_fp;
    wb_o.preg  = a3_op_q.pdst;
    wb_o.data  = a3_op_q.result ? head_result_i : a3_result;

    // A head op whose virtual page found the SQ's one page register taken
    // is refetched at the head, when every older head op has left
    finish_o       = '0;
    finish_o.valid = a3_live && (a3_done_q || head_lost_i) && !a3_op_q.walk
                     && !a3_own_group_flush;
    finish_o.gct   = a3_op_q.gct;
    finish_o.slot  = a3_op_q.slot;
    finish_o.exc   = a3_op_q.result ? head_exc_i : a3_exc_q;
    if (head_lost_i) begin
      finish_o.exc = '{valid: 1'b1, cause: EXC_FLUSH_ORDER};
    end
    finish_o.tval = finish_o.exc.valid ? a3_vaddr_q : '0;
  end

  assign reject_o = a3_live && a3_op_q.load && !a3_op_q.walk && !a3_done_q;

  // Ordering violations found in A2
  always_comb begin
    order_o       = '0;
    train_o       = 1'b0;
    train_index_o = a3_sta_hit_q.dep_index;
    if (a3_live && a3_sta_hit) begin
      order_o.valid  = 1'b1;
      order_o.gct    = a3_sta_hit_q.gct;
      order_o.scalar = a3_sta_own_group;
      train_o        = 1'b1;
    end else if (a3_live && a3_load_hit_q.hit) begin
      order_o.valid  = 1'b1;
      order_o.gct    = a3_load_hit_q.gct;
      order_o.scalar = 1'b0;
    end
  end

endmodule

// Load-store unit types shared by its pipes and queues.
package enc_lsu_pkg;

  import enc_pkg::*;

  // ==========================================================================
  // SIZES
  // ==========================================================================
  localparam int unsigned DW_BYTES = 8;
  localparam int unsigned OFFSET_W = 12;  // page offset
  localparam int unsigned DW_ADDR_W = OFFSET_W - 3;  // doubleword within a page
  localparam int unsigned DEP_ENTRIES = 256;
  localparam int unsigned DEP_INDEX_W = 8;
  localparam int unsigned DEP_CLEAR_W = 14;  // clear every 16,384 cycles
  localparam int unsigned URGENT_WAIT = 8;  // refused drain cycles before urgent
  localparam int unsigned URGENT_CNT_W = 4;
  // Highest virtual address bit an SQ entry keeps. Every address that passed
  // translation extends its bit 50 upward: Sv39 and Sv48 sign-extend, and
  // physical and Sv48x4 guest physical addresses fit in 50 bits.
  localparam int unsigned KEPT_VADDR_HI = 50;

  typedef logic [DW_BYTES-1:0] byte_mask_t;
  typedef logic [LQ_DEPTH-1:0] lq_vec_t;
  typedef logic [SQ_DEPTH-1:0] sq_vec_t;

  // ==========================================================================
  // REJECTS
  // ==========================================================================
  typedef enum logic [2:0] {
    REJ_NONE,
    REJ_SET_MISPREDICT,
    REJ_MISS,
    REJ_BANK_CONFLICT,
    REJ_DATA_NOT_READY,
    REJ_TLB_MISS,
    REJ_STORE_ADDRESS,      // flagged load waits for older store addresses
    REJ_HEAD                // LR or I/O load, performed at the GCT head
  } reject_e;

  // Load queue entry state
  typedef enum logic [2:0] {
    LQ_PENDING,             // allocated, not yet through A3
    LQ_WAIT,                // rejected, waiting for its reason to clear
    LQ_READY,               // may be recycled
    LQ_RECYCLE,             // recycle announced, back in the pipe
    LQ_DONE                 // finished
  } lq_state_e;

  // ==========================================================================
  // PIPE OPERATION
  // ==========================================================================
  typedef struct packed {
    logic              valid;
    logic              load;        // else store address
    logic              recycled;
    gct_tag_t          gct;
    logic [SLOT_W-1:0] slot;
    op_t               op;
    mem_size_e         size;
    logic              sign;
    logic              dst_valid;
    logic              is_fp;
    preg_t             pdst;
    lsq_id_t           lq_id;
    lsq_id_t           sq_id;
    logic              fill_err;    // recycled after a failed fill
    logic              walk;        // PTE read of a table walker
    logic              walk_id;
    logic              result;      // result of a head op, makes no access
    acc_ctx_t          ctx;         // translation context, kept to the finish
  } ls_op_t;

  // Kill of a pipe op by a flush or an older redirect
  typedef struct packed {
    logic    flush;
    logic    redirect;
    lsq_id_t lq_id;       // first LQ id removed by the redirect
    lsq_id_t sq_id;
    lsq_id_t lq_head;
    lsq_id_t sq_head;
  } kill_t;

  // Static part of a load queue entry, written in D3
  typedef struct packed {
    gct_tag_t               gct;
    logic [SLOT_W-1:0]      slot;
    op_t                    op;
    mem_size_e              size;
    logic                   sign;
    logic                   dst_valid;
    logic                   is_fp;
    preg_t                  pdst;
    lsq_id_t                lq_id;
    lsq_id_t                sq_id;
    logic [DEP_INDEX_W-1:0] dep_index;
  } lq_info_t;

  // Static part of a store queue entry, written in D3
  typedef struct packed {
    gct_tag_t          gct;
    logic [SLOT_W-1:0] slot;
    op_t               op;
    mem_size_e         size;
    logic              dst_valid;
    preg_t             pdst;
    lsq_id_t           lq_id;
  } sq_info_t;

  // Address record at the end of A1
  typedef struct packed {
    logic                  valid;
    logic [LSQ_IDX_W-1:0]  idx;
    vaddr_t                vaddr;
    byte_mask_t            mask;
    logic [SETPRED_HASH_W-1:0] hash;
    logic                  expose;      // visible to store searches
  } addr_rec_t;

  // Physical page and way record at the end of A2
  typedef struct packed {
    logic                  valid;
    logic [LSQ_IDX_W-1:0]  idx;
    logic [PPN_W-1:0]      ppn;
    logic                  way_valid;
    logic [DC_WAY_W-1:0]   way;
    logic                  owned;       // line held in M or E
    logic                  fault;       // access faulted, forwards nothing
    logic                  head_op;     // SC, AMO or I/O store, performed at the GCT head
    logic [VADDR_W-1:OFFSET_W] vpn;     // virtual page, kept for a head op's fault
    acc_ctx_t              ctx;
  } page_rec_t;

  // Load outcome at the end of A3
  typedef struct packed {
    logic                  valid;
    logic [LSQ_IDX_W-1:0]  idx;
    logic                  done;        // finished, with or without exception
    reject_e               reason;
    logic                  ready_now;   // the reason cleared already
    logic [MSHR_ID_W-1:0]  mshr;
    logic [LSQ_IDX_W-1:0]  block_idx;   // store whose data is awaited
    logic                  fill_err;    // its fill ended with a bus error
  } outcome_t;

  // STA ownership request that the D-cache took in A3, started or joined
  typedef struct packed {
    logic                  valid;
    logic [LSQ_IDX_W-1:0]  idx;
    logic [MSHR_ID_W-1:0]  mshr;
  } sta_own_t;

  // Store whose run after a scalar flush takes the access fault that its
  // ownership request found before the flush
  typedef struct packed {
    logic                  valid;
    lsq_id_t               sq_id;
  } sq_replay_t;

  // STA that missed the DTLB, at the end of A3
  typedef struct packed {
    logic                  valid;
    logic                  ready_now;   // its walk ended in that cycle
    ls_op_t                op;
    vaddr_t                vaddr;
  } sta_retry_t;

  // PTE read outcome at the end of A3
  typedef struct packed {
    logic                  valid;
    logic                  id;
    logic                  done;
    reject_e               reason;
    logic                  ready_now;
    logic [MSHR_ID_W-1:0]  mshr;
    logic                  err;
    xlen_t                 data;
    logic [DC_WAY_W-1:0]   way;         // hit way, read on a set mispredict
  } walk_outcome_t;

  // Way that a resent PTE read asks the D-cache for in place of the predictor
  typedef struct packed {
    logic                  valid;
    logic [DC_WAY_W-1:0]   way;
  } way_hint_t;

  // Search of younger loads by a store address (A2) or an older load (A2)
  typedef struct packed {
    logic                  valid;
    lsq_id_t               from_id;     // first LQ id that is younger
    logic [DW_ADDR_W-1:0]  dw;
    byte_mask_t            mask;
    logic [PPN_W-1:0]      ppn;
  } lq_search_t;

  typedef struct packed {
    logic                   hit;
    logic [LSQ_IDX_W-1:0]   idx;        // oldest hit
    gct_tag_t               gct;
    logic [DEP_INDEX_W-1:0] dep_index;
  } lq_hit_t;

  // Forwarding result per load byte, A2
  typedef struct packed {
    byte_mask_t            hit;         // byte comes from a store
    logic                  not_ready;   // some selected store has no data yet
    logic [LSQ_IDX_W-1:0]  block_idx;
    logic                  addr_wait;   // an older store has no address
    logic [DW_BYTES*8-1:0] data;        // forwarded bytes in their lanes
  } fwd_t;

  // ==========================================================================
  // ACCESSES AT THE HEAD
  // ==========================================================================
  // Queue entry offered to the head unit: the LQ head for LR and I/O loads,
  // the SQ head for SC, AMOs and I/O stores
  typedef struct packed {
    logic              valid;
    gct_tag_t          gct;
    logic [SLOT_W-1:0] slot;
    op_t               op;
    mem_size_e         size;
    logic              sign;
    logic              dst_valid;
    preg_t             pdst;
    lsq_id_t           lq_id;
    lsq_id_t           sq_id;
    vaddr_t            vaddr;
    paddr_t            paddr;
    xlen_t             data;        // store data, right-aligned
    acc_ctx_t          ctx;
  } head_entry_t;

  // ==========================================================================
  // HELPERS
  // ==========================================================================
  // HLV, HLVX and HSV translate as V=1 at hstatus.SPVP, every other access
  // in the load-store mode
  function automatic acc_ctx_t access_ctx(logic [2:0] rm, acc_ctx_t ls_ctx, acc_ctx_t hyp_ctx);
    acc_ctx_t ctx;
    ctx      = rm[RM_HYP] ? hyp_ctx : ls_ctx;
    ctx.hlvx = rm[RM_HYP] && rm[RM_HLVX];
    return ctx;
  endfunction

  function automatic byte_mask_t size_mask(mem_size_e size, logic [2:0] offset);
    byte_mask_t base;
    case (size)
      SIZE_B:  base = 8'h01;
      SIZE_H:  base = 8'h03;
      SIZE_W:  base = 8'h0f;
      default: base = 8'hff;
    endcase
    return base << offset;
  endfunction

  function automatic logic misaligned(mem_size_e size, logic [2:0] offset);
    case (size)
      SIZE_H:  return offset[0];
      SIZE_W:  return |offset[1:0];
      SIZE_D:  return |offset;
      default: return 1'b0;
    endcase
  endfunction

  // Position of entry idx counted from the head, modulo the depth
  function automatic logic [LSQ_IDX_W-1:0] queue_pos(logic [LSQ_IDX_W-1:0] idx,
                                                     logic [LSQ_IDX_W-1:0] head);
    return idx - head;
  endfunction

  // Number of entries from id b up to id a
  function automatic logic [LSQ_IDX_W:0] lsq_dist(lsq_id_t a, lsq_id_t b);
    return {a.wrap, a.idx} - {b.wrap, b.idx};
  endfunction

  // Age order of two live ids, counted from the queue head. The shared
  // compare cannot tell a full queue from an empty one, so it is not used.
  function automatic logic lsq_before(lsq_id_t a, lsq_id_t b, lsq_id_t head);
    return lsq_dist(a, head) < lsq_dist(b, head);
  endfunction

  function automatic lsq_id_t lsq_add(lsq_id_t a, logic [LSQ_IDX_W:0] n);
    return lsq_id_t'({a.wrap, a.idx} + n);
  endfunction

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

  // The searches below are written as one-hot selects over masks, because
  // synthesis kept a loop of conditional assignments as a priority chain
  localparam int unsigned QUEUE_DEPTH = (LQ_DEPTH > SQ_DEPTH) ? LQ_DEPTH : SQ_DEPTH;

  typedef logic [QUEUE_DEPTH-1:0] queue_vec_t;

  function automatic queue_vec_t lowest_bit(queue_vec_t vec);
    queue_vec_t lowest;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      lowest[i] = vec[i] && !(|(vec & ((queue_vec_t'(1) << i) - 1'b1)));
    end
    return lowest;
  endfunction

  function automatic queue_vec_t highest_bit(queue_vec_t vec);
    queue_vec_t highest;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      highest[i] = vec[i] && !(|(vec & ~((queue_vec_t'(2) << i) - 1'b1)));
    end
    return highest;
  endfunction

  function automatic logic [LSQ_IDX_W-1:0] encode(queue_vec_t onehot);
    logic [LSQ_IDX_W-1:0] idx;
    idx = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      idx = idx | (onehot[i] ? LSQ_IDX_W'(i) : '0);
    end
    return idx;
  endfunction

  // Lowest set bit at or above start, else lowest set bit overall, one-hot
  function automatic logic [LQ_DEPTH-1:0] first_from_vec(logic [LQ_DEPTH-1:0] vec,
                                                         logic [LSQ_IDX_W-1:0] start);
    queue_vec_t from_start;
    queue_vec_t upper;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      from_start[i] = (LSQ_IDX_W'(i) >= start);
    end
    upper = queue_vec_t'(vec) & from_start;
    return LQ_DEPTH'(lowest_bit((|upper) ? upper : queue_vec_t'(vec)));
  endfunction

  function automatic logic [LSQ_IDX_W-1:0] first_from(logic [LQ_DEPTH-1:0] vec,
                                                      logic [LSQ_IDX_W-1:0] start);
    return encode(queue_vec_t'(first_from_vec(vec, start)));
  endfunction

  // Highest set bit below limit, else highest set bit overall, one-hot
  function automatic logic [SQ_DEPTH-1:0] last_before_vec(logic [SQ_DEPTH-1:0] vec,
                                                          logic [LSQ_IDX_W-1:0] limit);
    queue_vec_t below_limit;
    queue_vec_t below;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      below_limit[i] = (LSQ_IDX_W'(i) < limit);
    end
    below = queue_vec_t'(vec) & below_limit;
    return SQ_DEPTH'(highest_bit((|below) ? below : queue_vec_t'(vec)));
  endfunction

  function automatic logic [LSQ_IDX_W-1:0] last_before(logic [SQ_DEPTH-1:0] vec,
                                                       logic [LSQ_IDX_W-1:0] limit);
    return encode(queue_vec_t'(last_before_vec(vec, limit)));
  endfunction

endpackage

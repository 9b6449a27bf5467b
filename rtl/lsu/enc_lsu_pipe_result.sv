// A3 of a load-store pipe: merge, align, miss request and results.
module enc_lsu_pipe_result
  import enc_pkg::*;
  import enc_lsu_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  kill_t                     kill_now_i,

  // A2 STATE AND OUTCOME
  input  ls_op_t                    a2_op_i,
  input  logic                      a2_live_i,
  input  vaddr_t                    a2_vaddr_i,
  input  logic [PPN_W-1:0]          a2_ppn_i,
  input  logic                      a2_done_i,
  input  reject_e                   a2_reason_i,
  input  exc_t                      a2_exc_i,
  input  hyp_trap_t                 a2_htrap_i,
  input  logic                      a2_load_ok_i,
  input  logic                      a2_own_req_i,
  // verilator lint_off UNUSEDSIGNAL
  // Shared structs carry fields this module does not read
  input  dc_resp_a2_t               dcu_resp_i,
  input  fwd_t                      fwd_i,
  // verilator lint_on UNUSEDSIGNAL

  // LOAD QUEUE SEARCHES
  input  logic                      sta_search_valid_i,
  input  lq_hit_t                   sta_hit_i,
  input  logic                      sta_cancel_i,   // every A2 hit rejected in A3
  input  logic                      load_search_valid_i,
  input  lq_hit_t                   load_hit_i,

  // D-CACHE AND MMU
  output dc_miss_req_t              dcu_miss_o,
  input  dc_miss_resp_t             dcu_miss_i,
  // verilator lint_off UNUSEDSIGNAL
  // Shared structs carry fields this module does not read
  input  line_event_t               dcu_event_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                      mmu_fill_i,

  // QUEUE RECORDS
  output outcome_t                  outcome_o,
  output walk_outcome_t             walk_outcome_o,
  output sta_retry_t                sta_retry_o,
  output sta_own_t                  sta_own_o,

  // HEAD OP RESULT
  input  xlen_t                     head_result_i,
  input  exc_t                      head_exc_i,
  input  logic                      head_lost_i,    // the SQ refused this op's head-op record

  // RESULTS
  output wb_t                       wb_o,
  output finish_t                   finish_o,
  output logic                      finish_free_o,  // no finish on this bus, from registers
  output logic                      reject_o,
  output order_flush_t              order_o,
  output logic                      train_o,
  output logic [DEP_INDEX_W-1:0]    train_index_o
);

  // ==========================================================================
  // A3 MERGE, ALIGN AND RESULTS
  // ==========================================================================
  ls_op_t                    a3_op_q;
  vaddr_t                    a3_vaddr_q;
  logic                      a3_done_q;
  reject_e                   a3_reason_q;
  exc_t                      a3_exc_q;
  hyp_trap_t                 a3_htrap_q;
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
      a3_op_q           <= a2_op_i;
      a3_op_q.valid     <= a2_live_i;
      a3_sta_hit_q      <= sta_hit_i;
      a3_sta_hit_q.hit  <= sta_hit_i.hit && sta_search_valid_i;
      a3_load_hit_q     <= load_hit_i;
      a3_load_hit_q.hit <= load_hit_i.hit && load_search_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a2_op_i.valid) begin
      a3_vaddr_q      <= a2_vaddr_i;
      a3_done_q       <= a2_done_i;
      a3_reason_q     <= a2_reason_i;
      a3_exc_q        <= a2_exc_i;
      a3_htrap_q      <= a2_htrap_i;
      a3_load_ok_q    <= a2_load_ok_i;
      a3_own_req_q    <= a2_own_req_i;
      a3_fwd_hit_q    <= fwd_i.hit;
      a3_fwd_data_q   <= fwd_i.data;
      a3_cache_data_q <= dcu_resp_i.data;
      a3_way_q        <= dcu_resp_i.way;
      a3_block_idx_q  <= fwd_i.block_idx;
      a3_ppn_q        <= a2_ppn_i;
    end
  end

  assign a3_live = a3_op_q.valid && !killed(a3_op_q, kill_now_i);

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

  // Ownership request of the STA, recorded in its SQ entry once taken
  always_comb begin
    sta_own_o       = '0;
    sta_own_o.valid = a3_miss_req && !a3_op_q.load && dcu_miss_i.ack;
    sta_own_o.idx   = a3_op_q.sq_id.idx;
    sta_own_o.mshr  = dcu_miss_i.mshr;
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
  logic a3_trap;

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

    // Every fault reported here has the virtual address as its trap value,
    // so GVA follows the context. The two flush causes are not traps.
    a3_trap = finish_o.exc.valid
              && !(finish_o.exc.cause inside {EXC_FLUSH_ORDER, EXC_FLUSH_SCALAR});
    if (a3_trap) begin
      finish_o.htrap     = a3_htrap_q;
      finish_o.htrap.gva = a3_op_q.ctx.virt;
    end
  end

  // The bus is surely left idle when A3 holds no op that can finish
  assign finish_free_o = !a3_op_q.valid || a3_op_q.walk || (!a3_done_q && !head_lost_i);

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

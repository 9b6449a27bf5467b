// RF to A1 of a load-store pipe: address, array requests and address records.
module enc_lsu_pipe_addr
  import enc_pkg::*;
  import enc_lsu_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  kill_t                     kill_now_i,

  // ISSUE AND OPERANDS
  // verilator lint_off UNUSEDSIGNAL
  // Shared structs carry fields this module does not read
  input  issue_t                    issue_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                      kill_i,
  input  xlen_t                     base_i,
  input  acc_ctx_t                  ls_ctx_i,
  input  acc_ctx_t                  hyp_ctx_i,

  // RECYCLED LOAD IN A0
  input  ls_op_t                    recycle_op_i,
  input  vaddr_t                    recycle_vaddr_i,
  input  logic [SETPRED_HASH_W-1:0] recycle_hash_i,
  input  way_hint_t                 recycle_way_i,

  // ARRAY REQUESTS IN A0
  output tlb_req_t                  mmu_req_o,
  output dc_req_a0_t                dcu_req_o,
  // verilator lint_off UNUSEDSIGNAL
  // Shared structs carry fields this module does not read
  input  line_event_t               dcu_event_i,
  // verilator lint_on UNUSEDSIGNAL

  // ADDRESS RECORDS AND FORWARDING REQUEST IN A1
  output addr_rec_t                 lq_addr_o,
  output addr_rec_t                 sq_addr_o,
  input  lq_vec_t                   lq_flagged_i,
  input  lsq_id_t                   sq_noaddr_id_i,
  input  lsq_id_t                   sq_head_i,
  output logic                      fwd_req_o,
  output lsq_id_t                   fwd_sq_id_o,
  output logic [DW_ADDR_W-1:0]      fwd_dw_o,
  output byte_mask_t                fwd_mask_o,

  // A1 STATE
  output ls_op_t                    a1_op_o,
  output logic                      a1_live_o,
  output vaddr_t                    a1_vaddr_o,
  output byte_mask_t                a1_mask_o,
  output logic                      a1_misaligned_o,
  output logic                      a1_stale_o,
  output logic                      a1_addr_wait_o
);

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
    rf_op.ctx       = access_ctx(issue_i.rop.uop.rm, ls_ctx_i, hyp_ctx_i);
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
      a0_op_q.valid <= rf_op.valid && !killed(rf_op, kill_now_i);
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
    mmu_req_o.ctx   = a0_op.ctx;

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
      a1_op_q.valid <= a0_op.valid && !killed(a0_op, kill_now_i);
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

  assign a1_live = a1_op_q.valid && !killed(a1_op_q, kill_now_i);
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


  assign a1_op_o         = a1_op_q;
  assign a1_live_o       = a1_live;
  assign a1_vaddr_o      = a1_vaddr_q;
  assign a1_mask_o       = a1_mask_q;
  assign a1_misaligned_o = a1_misaligned_q;
  assign a1_stale_o      = a1_stale_q;
  assign a1_addr_wait_o  = a1_addr_wait;

endmodule

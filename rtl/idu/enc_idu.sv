// Instruction decode unit: extraction, RVC expansion, decode, cracking, grouping and dispatch.
module enc_idu
  import enc_pkg::*;
  import enc_idu_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  csr_state_t                           gct_csr_i,
  // Only the valid bits (and the scalar request) are read: everything in the
  // IDU is younger than any dispatched group, so either flush clears it all.
  /* verilator lint_off UNUSEDSIGNAL */
  input  flush_t                               gct_flush_i,
  input  redirect_t                            fxu_redirect_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  fetch_packet_t                        ifu_idu_fetch_i,
  input  logic                                 ifu_idu_fetch_valid_i,
  output logic                                 idu_ifu_fetch_ready_o,
  output idu_redirect_t                        idu_redirect_o,
  input  logic [GCT_IDX_W-1:0]                 gct_idu_free_i,
  input  logic                                 gct_idu_empty_i,
  input  logic [PREG_W-1:0]                    map_idu_free_int_i,
  input  logic [PREG_W-1:0]                    map_idu_free_fp_i,
  input  logic [ISU_SIDES-1:0][ISU_CNT_W-1:0]  isu_idu_free_i,
  input  logic [ISU_SIDES-1:0][BQ_IDX_W-1:0]   isu_idu_bq_free_i,
  input  logic [LSQ_IDX_W:0]                   lsu_idu_lq_free_i,
  input  logic [LSQ_IDX_W:0]                   lsu_idu_sq_free_i,
  output disp_group_t                          idu_dispatch_o
);

  // ==========================================================================
  // FLUSHES
  // ==========================================================================
  logic          flush_any;
  logic          redirect_fire;
  logic          redirect_valid_q;
  idu_redirect_t redirect_q;
  logic          buffer_kill;

  assign flush_any   = gct_flush_i.valid || fxu_redirect_i.valid;
  assign buffer_kill = flush_any || redirect_fire || redirect_valid_q;

  // ==========================================================================
  // D1: INSTRUCTION BUFFER AND EXTRACTION
  // ==========================================================================
  fetch_inst_t [DECODE_WIDTH-1:0] d2_inst;
  logic                           d2_accept;
  /* verilator lint_off UNUSEDSIGNAL */ // read by the bound checker
  logic [IBUF_IDX_W:0]            ibuf_count;
  /* verilator lint_on UNUSEDSIGNAL */

  enc_idu_fetch_buffer u_fetch_buffer (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .kill_i        (buffer_kill),
    .fetch_i       (ifu_idu_fetch_i),
    .fetch_valid_i (ifu_idu_fetch_valid_i),
    .fetch_ready_o (idu_ifu_fetch_ready_o),
    .d2_accept_i   (d2_accept),
    .d2_inst_o     (d2_inst),
    .count_o       (ibuf_count)
  );

  // ==========================================================================
  // D2: DECODE AND CRACK
  // ==========================================================================
  decoded_inst_t [DECODE_WIDTH-1:0] decoded;

  for (genvar k = 0; k < DECODE_WIDTH; k++) begin : g_decode
    enc_idu_decode u_decode (
      .inst_i    (d2_inst[k]),
      .csr_i     (gct_csr_i),
      .decoded_o (decoded[k])
    );
  end

  // ==========================================================================
  // D2: SURPRISE BRANCHES
  // ==========================================================================
  decoded_inst_t [DECODE_WIDTH-1:0] checked;
  logic [DECODE_WIDTH-1:0]          redirect_slot;
  idu_redirect_t [DECODE_WIDTH-1:0] redirect_request;

  always_comb begin
    vaddr_t next_pc;
    vaddr_t jump_target;
    logic   is_jal;
    logic   is_jalr;

    checked          = decoded;
    redirect_slot    = '0;
    redirect_request = '0;
    for (int k = 0; k < DECODE_WIDTH; k++) begin
      next_pc     = d2_inst[k].pc + (d2_inst[k].rvc ? 64'd2 : 64'd4);
      jump_target = prefix_sum(
          d2_inst[k].pc,
          {{32{decoded[k].uop[0].imm[31]}}, decoded[k].uop[0].imm},
          1'b0
      );
      is_jal      = decoded[k].uop[0].fu == FU_BR && decoded[k].uop[0].op == op_t'(BR_JAL);
      is_jalr     = decoded[k].uop[0].fu == FU_BR && decoded[k].uop[0].op == op_t'(BR_JALR);

      redirect_request[k].br_pc   = d2_inst[k].pc;
      redirect_request[k].br_kind = decoded[k].kind;
      redirect_request[k].meta    = d2_inst[k].meta;
      redirect_request[k].rvc     = d2_inst[k].rvc;
      if (!decoded[k].pred_taken) begin
        checked[k].pred_target = next_pc;
      end

      if (d2_inst[k].refetch) begin
        // The fetch packet ended inside this instruction
        redirect_slot[k]            = 1'b1;
        redirect_request[k].pc      = d2_inst[k].pc;
        redirect_request[k].br_pc   = d2_inst[k].pred_pc;
        redirect_request[k].br_kind = BRK_NONE;
      end else if (is_jal && (!decoded[k].pred_taken || decoded[k].pred_target != jump_target)) begin
        redirect_slot[k]          = 1'b1;
        redirect_request[k].pc    = jump_target;
        redirect_request[k].taken = 1'b1;
        checked[k].pred_taken     = 1'b1;
        checked[k].pred_target    = jump_target;
      end else if (decoded[k].kind == BRK_COND && !decoded[k].pred_taken
                   && d2_inst[k].meta.sdt_taken) begin
        // Surprise conditional branch that the surprise table calls taken
        redirect_slot[k]          = 1'b1;
        redirect_request[k].pc    = jump_target;
        redirect_request[k].taken = 1'b1;
        checked[k].pred_taken     = 1'b1;
        checked[k].pred_target    = jump_target;
      end else if (is_jalr && !decoded[k].pred_taken && decoded[k].kind == BRK_RET) begin
        // Surprise return: the stack top from before this block
        redirect_slot[k]          = 1'b1;
        redirect_request[k].pc    = d2_inst[k].meta.ras_top;
        redirect_request[k].taken = 1'b1;
        checked[k].pred_taken     = 1'b1;
        checked[k].pred_target    = d2_inst[k].meta.ras_top;
      end else if (is_jalr && !decoded[k].pred_taken) begin
        // Unknown target: hold fetch, the JALR resolves as a mispredict
        redirect_slot[k]          = 1'b1;
        redirect_request[k].pc    = next_pc;
        redirect_request[k].stop  = 1'b1;
        redirect_request[k].taken = 1'b1;
      end else if (decoded[k].pred_taken && decoded[k].kind == BRK_NONE) begin
        // Name the predicted address so the predictor can drop that entry
        redirect_slot[k]            = 1'b1;
        redirect_request[k].pc      = next_pc;
        redirect_request[k].br_pc   = d2_inst[k].pred_pc;
        redirect_request[k].br_kind = BRK_NONE;
        checked[k].pred_taken       = 1'b0;
        checked[k].pred_target      = next_pc;
      end
      redirect_slot[k] = redirect_slot[k] && d2_inst[k].valid;
    end
  end

  // Oldest redirect wins and removes everything younger
  logic [DECODE_WIDTH-1:0] oq_write;
  idu_redirect_t           redirect_next;
  logic                    oq_room;

  always_comb begin
    logic older_redirect;

    older_redirect = 1'b0;
    redirect_next  = '0;
    for (int k = 0; k < DECODE_WIDTH; k++) begin
      oq_write[k] = d2_accept && d2_inst[k].valid && !older_redirect
                    && !(redirect_slot[k] && d2_inst[k].refetch);
      if (redirect_slot[k] && !older_redirect) begin
        redirect_next       = redirect_request[k];
        redirect_next.valid = 1'b1;
      end
      older_redirect = older_redirect || redirect_slot[k];
    end
  end

  assign d2_accept     = oq_room && !flush_any;
  assign redirect_fire = d2_accept && redirect_next.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      redirect_valid_q <= 1'b0;
    end else begin
      redirect_valid_q <= redirect_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (redirect_fire) begin
      redirect_q <= redirect_next;
    end
  end

  // A flush in the same cycle overrides the decode redirect
  always_comb begin
    idu_redirect_o       = redirect_q;
    idu_redirect_o.valid = redirect_valid_q && !flush_any;
  end

  // ==========================================================================
  // OVERFLOW QUEUE
  // ==========================================================================
  logic [DECODE_WIDTH-1:0]          queue_head_valid;
  decoded_inst_t [DECODE_WIDTH-1:0] queue_head;
  logic                             queue_empty;
  logic [DECODE_WIDTH-1:0]          oq_head_valid;   // what G1 groups
  decoded_inst_t [DECODE_WIDTH-1:0] oq_head;
  logic [1:0]                       oq_pop;
  logic [OQ_CNT_W-1:0]              oq_count;

  enc_idu_overflow_queue u_overflow_queue (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_i      (flush_any),
    .write_i      (oq_write),
    .write_inst_i (checked),
    .room_o       (oq_room),
    .head_valid_o (queue_head_valid),
    .head_inst_o  (queue_head),
    .pop_i        (oq_pop),
    .count_o      (oq_count)
  );

  // An empty queue lets G1 group what D2 writes in the same cycle. D2 still
  // writes every instruction and G1's pops retire the grouped ones, so the
  // rest stay at the head.
  assign queue_empty   = (oq_count == '0);
  assign oq_head_valid = queue_empty ? oq_write : queue_head_valid;
  assign oq_head       = queue_empty ? checked : queue_head;

  // ==========================================================================
  // G1 AND G2: GROUPING AND DISPATCH
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  logic       scalar_active;
  logic [1:0] group_insts;
  /* verilator lint_on UNUSEDSIGNAL */

  enc_idu_group u_group (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .scalar_mode_i        (gct_csr_i.scalar_mode),
    .gct_flush_valid_i    (gct_flush_i.valid),
    .gct_flush_scalar_i   (gct_flush_i.scalar),
    .fxu_redirect_valid_i (fxu_redirect_i.valid),
    .head_valid_i         (oq_head_valid),
    .head_inst_i          (oq_head),
    .pop_o                (oq_pop),
    .gct_free_i           (gct_idu_free_i),
    .gct_empty_i          (gct_idu_empty_i),
    .free_int_i           (map_idu_free_int_i),
    .free_fp_i            (map_idu_free_fp_i),
    .isu_free_i           (isu_idu_free_i),
    .bq_free_i            (isu_idu_bq_free_i),
    .lq_free_i            (lsu_idu_lq_free_i),
    .sq_free_i            (lsu_idu_sq_free_i),
    .dispatch_o           (idu_dispatch_o),
    .scalar_active_o      (scalar_active),
    .group_insts_o        (group_insts)
  );

endmodule

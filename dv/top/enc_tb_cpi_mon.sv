// CPI monitor, bound into the core: the cause of every cycle in which no group completes.
module enc_tb_cpi_mon
  import enc_pkg::*;
  import enc_idu_pkg::*;
(
  input logic                                 clk_i,
  input logic                                 rst_ni,

  // GCT head
  input logic                                 gct_dispatch,
  input gct_tag_t                             gct_tail,
  input logic                                 gct_head_valid,
  input gct_tag_t                             gct_head,
  input logic [SLOTS-1:0]                     gct_head_live,
  input logic [SLOTS-1:0]                     gct_head_done,
  input logic                                 gct_complete,
  input disp_group_t                          idu_dispatch,

  // Restarts
  input redirect_t                            fxu_redirect,
  input flush_t                               gct_flush,
  input idu_redirect_t                        idu_redirect,
  input logic                                 icache_miss_wait,

  // G2 resource check
  input logic                                 group_valid,
  input logic                                 group_fire,
  input logic                                 group_flushed,
  input logic                                 serial_block,
  input group_need_t                          group_need,
  input logic [GCT_IDX_W-1:0]                 gct_free,
  input logic [PREG_W-1:0]                    free_int,
  input logic [PREG_W-1:0]                    free_fp,
  input logic [ISU_SIDES-1:0][ISU_CNT_W-1:0]  isu_free,
  input logic [ISU_SIDES-1:0][BQ_IDX_W-1:0]   bq_free,
  input logic [LSQ_IDX_W:0]                   lq_free,
  input logic [LSQ_IDX_W:0]                   sq_free
);

  // ==========================================================================
  // CAUSES
  // ==========================================================================
  // Printed in this order, one line each
  typedef enum int unsigned {
    CPI_COMPLETE,
    CPI_EMPTY_MISPREDICT,
    CPI_EMPTY_ICACHE,
    CPI_EMPTY_FLUSH,
    CPI_EMPTY_DECODE_REDIRECT,
    CPI_EMPTY_OTHER,
    CPI_HEAD_LOAD,
    CPI_HEAD_STORE,
    CPI_HEAD_DIVIDER,
    CPI_HEAD_FPU,
    CPI_HEAD_MULTIPLY,
    CPI_HEAD_INTEGER,
    CPI_HELD_GCT_FULL,
    CPI_HELD_INT_FREE_LIST,
    CPI_HELD_FP_FREE_LIST,
    CPI_HELD_ISSUE_SIDE,
    CPI_HELD_BRANCH_QUEUE,
    CPI_HELD_LQ_FULL,
    CPI_HELD_SQ_FULL,
    CPI_HELD_SERIALIZER,
    CPI_OTHER,
    CPI_CAUSES
  } cpi_cause_e;

  localparam string CAUSE_NAMES [CPI_CAUSES] = '{
    "complete", "empty_mispredict", "empty_icache", "empty_flush", "empty_decode_redirect",
    "empty_other", "head_load", "head_store", "head_divider", "head_fpu", "head_multiply",
    "head_integer", "held_gct_full",
    "held_int_free_list", "held_fp_free_list", "held_issue_side", "held_branch_queue",
    "held_lq_full", "held_sq_full", "held_serializer", "other"
  };

  // Last restart of the front end with no group dispatched since
  typedef enum int unsigned {
    RESTART_NONE,
    RESTART_MISPREDICT,
    RESTART_FLUSH,
    RESTART_DECODE
  } restart_e;

  longint unsigned counts [CPI_CAUSES];
  longint unsigned window_cycles;
  restart_e        restart;
  fu_e             slot_fu [GCT_DEPTH][SLOTS];

  // ==========================================================================
  // CLASSIFICATION
  // ==========================================================================
  function automatic cpi_cause_e held_cause();
    if (gct_free == '0) begin
      return CPI_HELD_GCT_FULL;
    end
    if (free_int < PREG_W'(group_need.int_dst)) begin
      return CPI_HELD_INT_FREE_LIST;
    end
    if (free_fp < PREG_W'(group_need.fp_dst)) begin
      return CPI_HELD_FP_FREE_LIST;
    end
    if (isu_free[0] < ISU_CNT_W'(group_need.side[0])
        || isu_free[1] < ISU_CNT_W'(group_need.side[1])) begin
      return CPI_HELD_ISSUE_SIDE;
    end
    if (group_need.branch && bq_free[group_need.branch_side] == '0) begin
      return CPI_HELD_BRANCH_QUEUE;
    end
    if (lq_free < (LSQ_IDX_W + 1)'(group_need.loads)) begin
      return CPI_HELD_LQ_FULL;
    end
    if (sq_free < (LSQ_IDX_W + 1)'(group_need.stores)) begin
      return CPI_HELD_SQ_FULL;
    end
    if (serial_block) begin
      return CPI_HELD_SERIALIZER;
    end
    return CPI_OTHER;
  endfunction

  function automatic cpi_cause_e head_cause();
    logic [SLOTS-1:0] waiting = gct_head_live & ~gct_head_done;
    for (int k = 0; k < SLOTS; k++) begin
      if (waiting[k]) begin
        unique case (slot_fu[gct_head.idx][k])
          FU_LD:                      return CPI_HEAD_LOAD;
          FU_STA, FU_STD:             return CPI_HEAD_STORE;
          FU_DIV:                     return CPI_HEAD_DIVIDER;
          FU_FMA, FU_FMISC, FU_FDIV:  return CPI_HEAD_FPU;
          FU_MUL:                     return CPI_HEAD_MULTIPLY;
          default:                    return CPI_HEAD_INTEGER;
        endcase
      end
    end
    return CPI_OTHER;
  endfunction

  function automatic cpi_cause_e cause();
    bit held = group_valid && !group_fire && !group_flushed;
    if (gct_complete) begin
      return CPI_COMPLETE;
    end
    if (gct_head_valid) begin
      automatic cpi_cause_e at_head = head_cause();
      if (at_head inside {CPI_HEAD_LOAD, CPI_HEAD_DIVIDER, CPI_HEAD_FPU} || !held) begin
        return at_head;
      end
      return held_cause();
    end
    if (held) begin
      return held_cause();
    end
    if (icache_miss_wait) begin
      return CPI_EMPTY_ICACHE;
    end
    unique case (restart)
      RESTART_MISPREDICT: return CPI_EMPTY_MISPREDICT;
      RESTART_FLUSH:      return CPI_EMPTY_FLUSH;
      RESTART_DECODE:     return CPI_EMPTY_DECODE_REDIRECT;
      default:            return CPI_EMPTY_OTHER;
    endcase
  endfunction

  // ==========================================================================
  // COUNT
  // ==========================================================================
  // Only cycles between the scoreboard's sync and the tohost write count, the
  // window of the RESULT cycle figure
  function automatic bit in_window();
    return enc_tb_pkg::scoreboard != null && enc_tb_pkg::scoreboard.synced
        && !enc_tb_pkg::scoreboard.done;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart       <= RESTART_NONE;
      window_cycles = 0;
      for (int c = 0; c < CPI_CAUSES; c++) begin
        counts[c] = 0;
      end
    end else begin
      if (in_window()) begin
        counts[cause()]++;
        window_cycles++;
      end

      if (gct_dispatch) begin
        for (int k = 0; k < SLOTS; k++) begin
          slot_fu[gct_tail.idx][k] <= idu_dispatch.uop[k].fu;
        end
      end

      if (gct_flush.valid) begin
        restart <= RESTART_FLUSH;
      end else if (fxu_redirect.valid) begin
        restart <= RESTART_MISPREDICT;
      end else if (idu_redirect.valid) begin
        restart <= RESTART_DECODE;
      end else if (idu_dispatch.valid) begin
        restart <= RESTART_NONE;
      end
    end
  end

  // ==========================================================================
  // REPORT
  // ==========================================================================
  final begin
    $display("CPI cycles %0d", window_cycles);
    for (int c = 0; c < CPI_CAUSES; c++) begin
      $display("CPI %s %0d", CAUSE_NAMES[c], counts[c]);
    end
  end

endmodule

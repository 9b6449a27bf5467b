// Local types and constants of the issue unit.
package enc_isu_pkg;

  import enc_pkg::*;

  // ==========================================================================
  // SIZES
  // ==========================================================================
  localparam int unsigned ENTRY_W = 5;  // index into one side
  localparam int unsigned NUM_SRC = 3;
  localparam int unsigned PHASES = 2;  // shadow ids per load pipe
  localparam int unsigned SHADOW_W = NUM_LS_PIPES * PHASES;
  localparam int unsigned NUM_BUSES = 9;
  localparam int unsigned RESV_W = 8;  // write-slot horizon
  localparam int unsigned PIPE_W = 3;  // wakeup delay stages
  localparam int unsigned BQ_CNT_W = 3;

  typedef logic [SHADOW_W-1:0] shadow_t;
  typedef logic [ENTRY_W-1:0] entry_t;

  // Wakeup buses
  localparam int unsigned BUS_FX0 = 0;
  localparam int unsigned BUS_FX1 = 1;
  localparam int unsigned BUS_LS0 = 2;
  localparam int unsigned BUS_LS1 = 3;
  localparam int unsigned BUS_FP = 4;
  localparam int unsigned BUS_DIV = 5;
  localparam int unsigned BUS_FDIV = 6;
  localparam int unsigned BUS_FX0_SECOND = 7;  // second pick of FX0 after a reject
  localparam int unsigned BUS_FX1_SECOND = 8;

  // Write slot of a result, counted from its issue cycle
  localparam int unsigned WRITE_ALU = LAT_ALU + 2;
  localparam int unsigned WRITE_MUL = LAT_MUL + 2;
  localparam int unsigned WRITE_FMA = LAT_FMA + 2;
  localparam int unsigned WRITE_FMISC = LAT_FMISC + 2;

  // ==========================================================================
  // CLASSES
  // ==========================================================================
  typedef enum logic [1:0] {
    PORT_FX,
    PORT_LS,
    PORT_FP
  } port_e;

  localparam int unsigned NUM_PORT_CLASSES = 3;

  typedef enum logic [2:0] {
    WAKE_NONE,
    WAKE_ALU,
    WAKE_MUL,
    WAKE_LOAD,
    WAKE_FMA,
    WAKE_FMISC,
    WAKE_DIV,
    WAKE_FDIV
  } wake_e;

  localparam int unsigned NUM_WAKE_CLASSES = 8;

  // ==========================================================================
  // RECORDS
  // ==========================================================================
  typedef struct packed {
    logic    valid;
    logic    is_fp;
    preg_t   preg;
    shadow_t shadow;
  } wake_bus_t;

  // Result waiting in a wakeup delay line
  typedef struct packed {
    logic              valid;
    logic              is_fp;
    preg_t             preg;
    shadow_t           cancel;    // inherited shadows that drop it on a reject
    shadow_t           own;       // load's own shadow, set on the woken bits
    logic              aged;      // gct and slot known (not a recycled load)
    gct_tag_t          gct;
    logic [SLOT_W-1:0] slot;
  } wake_record_t;

  // Fields an entry keeps for wakeup, select and kill. The rest of the
  // micro-op sits in the payload arrays and is read after select.
  typedef struct packed {
    gct_tag_t             gct;
    logic [SLOT_W-1:0]    slot;
    preg_t                psrc1;
    preg_t                psrc2;
    preg_t                psrc3;
    logic [NUM_SRC-1:0]   src_fp;
    preg_t                pdst;
    logic                 dst_fp;
    bq_id_t               bq_id;
  } isu_tag_t;

  typedef struct packed {
    uop_t                 uop;
    lsq_id_t              lq_id;
    lsq_id_t              sq_id;
  } isu_payload_t;

  // Prediction of a group's branch, kept in RAM by GCT index
  typedef struct packed {
    logic                 pred_taken;
    vaddr_t               pred_target;
    bp_meta_t             meta;
  } isu_branch_t;

  // Selection handed from a side to the wakeup logic and the issue registers
  typedef struct packed {
    logic     valid;
    logic     live;      // not removed by a flush in its select cycle
    logic     replaced;  // first pick was rejected, this is the second pick
    entry_t   entry;
    wake_e    wake;
    shadow_t  shadow;
    isu_tag_t tag;
  } select_t;

  // ==========================================================================
  // HELPERS
  // ==========================================================================
  // The helpers look at a few fields of the micro-op
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_fp_data(uop_t uop);
    return (uop.src1_valid && uop.src1.is_fp) || (uop.src2_valid && uop.src2.is_fp);
  endfunction

  function automatic port_e port_of(uop_t uop);
    port_e port;
    unique case (uop.fu)
      FU_LD, FU_STA: port = PORT_LS;
      FU_FMA, FU_FMISC, FU_FDIV: port = PORT_FP;
      FU_STD: port = is_fp_data(uop) ? PORT_FP : PORT_FX;
      default: port = PORT_FX;
    endcase
    return port;
  endfunction

  // STA results (SC, AMO) come back through the recycle port, so they wake nothing here
  function automatic wake_e wake_of(uop_t uop);
    wake_e wake;
    unique case (uop.fu)
      FU_ALU, FU_BR, FU_SYS: wake = WAKE_ALU;
      FU_MUL: wake = WAKE_MUL;
      FU_DIV: wake = WAKE_DIV;
      FU_LD: wake = WAKE_LOAD;
      FU_FMA: wake = WAKE_FMA;
      FU_FMISC: wake = WAKE_FMISC;
      FU_FDIV: wake = WAKE_FDIV;
      default: wake = WAKE_NONE;
    endcase
    if (!uop.dst_valid && (wake != WAKE_DIV) && (wake != WAKE_FDIV)) begin
      wake = WAKE_NONE;
    end
    return wake;
  endfunction

  // Op of (gct, slot) is younger than the reference (gct, slot)
  function automatic logic younger_than(gct_tag_t gct, logic [SLOT_W-1:0] slot, gct_tag_t ref_gct,
                                        logic [SLOT_W-1:0] ref_slot);
    return gct_older(ref_gct, gct) || ((gct == ref_gct) && (slot > ref_slot));
  endfunction

  function automatic isu_tag_t tag_of(ren_uop_t rop);
    isu_tag_t tag;
    tag.gct       = rop.gct;
    tag.slot      = rop.slot;
    tag.psrc1     = rop.psrc1;
    tag.psrc2     = rop.psrc2;
    tag.psrc3     = rop.psrc3;
    tag.src_fp[0] = rop.uop.src1.is_fp;
    tag.src_fp[1] = rop.uop.src2.is_fp;
    tag.src_fp[2] = rop.uop.src3.is_fp;
    tag.pdst      = rop.pdst;
    tag.dst_fp    = rop.uop.dst.is_fp;
    tag.bq_id     = rop.bq_id;
    return tag;
  endfunction

  function automatic isu_payload_t payload_of(ren_uop_t rop);
    isu_payload_t payload;
    payload.uop   = rop.uop;
    payload.lq_id = rop.lq_id;
    payload.sq_id = rop.sq_id;
    return payload;
  endfunction

  function automatic ren_uop_t rop_of(isu_tag_t tag, isu_payload_t payload);
    ren_uop_t rop;
    rop.uop   = payload.uop;
    rop.gct   = tag.gct;
    rop.slot  = tag.slot;
    rop.psrc1 = tag.psrc1;
    rop.psrc2 = tag.psrc2;
    rop.psrc3 = tag.psrc3;
    rop.pdst  = tag.pdst;
    rop.lq_id = payload.lq_id;
    rop.sq_id = payload.sq_id;
    rop.bq_id = tag.bq_id;
    return rop;
  endfunction

  function automatic logic src_is_ready(logic valid, lreg_t lreg, preg_t preg);
    return !valid || (!lreg.is_fp && (preg == '0));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage

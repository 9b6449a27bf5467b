// Local sizes and the snapshot format of the register mapper.
package enc_map_pkg;

  import enc_pkg::*;

  // ==========================================================================
  // SIZES
  // ==========================================================================
  localparam int unsigned ARCH_REGS = 32;
  localparam int unsigned INT_FREE = NUM_PREG_INT - ARCH_REGS;  // x0 holds preg 0
  localparam int unsigned FP_FREE = NUM_PREG_FP - ARCH_REGS;
  localparam int unsigned FP_PREG_W = $clog2(NUM_PREG_FP);
  localparam int unsigned INT_PTR_W = $clog2(INT_FREE) + 1;
  localparam int unsigned FP_PTR_W = $clog2(FP_FREE) + 1;
  localparam int unsigned SNAP_ROWS = 64;  // register-file macro depth
  localparam int unsigned SNAP_IDX_W = $clog2(SNAP_ROWS);

  typedef logic [FP_PREG_W-1:0] fp_preg_t;

  // ==========================================================================
  // MAPPER STATE
  // ==========================================================================
  typedef struct packed {
    logic [INT_PTR_W-1:0]            int_head;
    logic [FP_PTR_W-1:0]             fp_head;
    logic [ARCH_REGS-1:1][PREG_W-1:0] int_map;
    fp_preg_t [ARCH_REGS-1:0]        fp_map;
  } snapshot_t;

  localparam int unsigned SNAP_W = $bits(snapshot_t);

  // Six entries per side, side 1 above side 0
  function automatic logic [SNAP_IDX_W-1:0] snap_index(bq_id_t id);
    return id.side ? SNAP_IDX_W'(id.idx) + SNAP_IDX_W'(BQ_DEPTH) : SNAP_IDX_W'(id.idx);
  endfunction

endpackage

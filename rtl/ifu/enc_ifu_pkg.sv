// Instruction fetch unit types: I-cache geometry, entry window and miss buffers.
package enc_ifu_pkg;

  import enc_pkg::*;

  // ==========================================================================
  // I-CACHE GEOMETRY
  // ==========================================================================
  localparam int unsigned IC_WAYS = 4;
  localparam int unsigned IC_WAY_W = 2;
  localparam int unsigned IC_SETS = 128;
  localparam int unsigned IC_SET_W = 7;
  localparam int unsigned IC_TAG_LO = LINE_OFF_W + IC_SET_W;
  localparam int unsigned IC_TAG_W = PADDR_W - IC_TAG_LO;
  localparam int unsigned IC_TAG_ROW_W = IC_TAG_W + 1;
  localparam int unsigned CHUNK_OFF_W = 4;
  localparam int unsigned LINE_CHUNK_W = LINE_OFF_W - CHUNK_OFF_W;
  localparam int unsigned IC_DATA_DEPTH = IC_SETS * LINE_BEATS;
  localparam int unsigned IC_ROW_W = IC_SET_W + LINE_CHUNK_W;
  localparam int unsigned CHUNK_W = VADDR_W - CHUNK_OFF_W;

  typedef logic [IC_SET_W-1:0] ic_set_t;
  typedef logic [IC_ROW_W-1:0] ic_row_t;
  typedef logic [CHUNK_W-1:0] chunk_t;
  typedef logic [FETCH_BYTES*8-1:0] chunk_data_t;
  typedef logic [PADDR_W-1:LINE_OFF_W] line_t;
  typedef logic [VADDR_W-1:LINE_OFF_W] vline_t;

  typedef struct packed {
    logic                valid;
    logic [IC_TAG_W-1:0] tag;
  } ic_tag_t;

  typedef struct packed {
    logic [IC_WAYS-1:0] way;    // one-hot
    ic_set_t            set;
    ic_tag_t            value;
  } ic_tag_write_t;

  typedef struct packed {
    logic [IC_WAYS-1:0] way;    // one-hot
    ic_row_t            row;
    chunk_data_t        value;
  } ic_data_write_t;

  // ==========================================================================
  // ENTRY WINDOW AND MISS BUFFERS
  // ==========================================================================
  localparam int unsigned WINDOW_DEPTH = 4;
  localparam int unsigned WINDOW_PTR_W = 2;
  localparam int unsigned NUM_MISS = 2;

  // FTQ entry with the chunk of its last byte worked out on arrival
  typedef struct packed {
    ftq_entry_t entry;
    chunk_t     end_chunk;
  } window_entry_t;

  typedef enum logic [1:0] {
    MISS_IDLE,
    MISS_REQUEST,
    MISS_FILL,
    MISS_ERROR
  } miss_state_e;

  // Outcome of prefetch candidates in one cycle. Each bit of other is a
  // separate candidate, so several can be dropped in one cycle.
  typedef struct packed {
    logic       itlb_miss;
    logic       no_exec;
    logic       pmp;
    logic       cached;
    logic [5:0] other;
  } prefetch_drop_t;

  typedef enum logic [1:0] {
    FENCE_IDLE,
    FENCE_DRAIN,
    FENCE_WALK,
    FENCE_RELEASE
  } fence_state_e;

  /* verilator lint_off UNUSEDSIGNAL */  // each field takes its own bits of the line
  function automatic ic_set_t ic_set_of(line_t line);
    return line[IC_TAG_LO-1:LINE_OFF_W];
  endfunction

  function automatic logic [IC_TAG_W-1:0] ic_tag_of(line_t line);
    return line[PADDR_W-1:IC_TAG_LO];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage

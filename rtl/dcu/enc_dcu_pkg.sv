// Local types and ACE encodings of the data cache.
package enc_dcu_pkg;

  import enc_pkg::*;

  // ==========================================================================
  // GEOMETRY
  // ==========================================================================
  localparam int unsigned LINE_W = PADDR_W - LINE_OFF_W;
  localparam int unsigned ROW_W = DC_SET_W + DC_WAY_W;  // data bank row
  localparam int unsigned DC_ROWS = DC_SETS * DC_WAYS;
  localparam int unsigned TAG_ROW_W = DC_WAYS * DC_TAG_W;
  localparam int unsigned PLRU_W = DC_WAYS - 1;
  localparam int unsigned SETPRED_N = 1 << SETPRED_HASH_W;
  localparam int unsigned LINE_BITS = LINE_BYTES * 8;
  localparam int unsigned BEAT_W = $clog2(LINE_BEATS);
  localparam int unsigned EVB_IDX_W = $clog2(NUM_EVB);
  localparam int unsigned DW_BYTES = XLEN / 8;
  localparam int unsigned SNOOP_HOLD_CYCLES = 128;  // LR reservation hold
  localparam int unsigned SNOOP_HOLD_W = $clog2(SNOOP_HOLD_CYCLES);

  typedef logic [LINE_W-1:0] line_addr_t;

  // ==========================================================================
  // ACE ENCODINGS
  // ==========================================================================
  localparam logic [3:0] ARSNOOP_READ_ONCE = 4'b0000;  // shareable domain
  localparam logic [3:0] ARSNOOP_READ_NO_SNOOP = 4'b0000;  // system domain
  localparam logic [3:0] ARSNOOP_READ_NSD = 4'b0011;
  localparam logic [3:0] ARSNOOP_READ_UNIQUE = 4'b0111;
  localparam logic [3:0] ARSNOOP_CLEAN_UNIQUE = 4'b1011;
  localparam logic [2:0] AWSNOOP_WRITE_BACK = 3'b011;
  localparam logic [2:0] AWSNOOP_WRITE_NO_SNOOP = 3'b000;
  localparam logic [1:0] DOMAIN_INNER = 2'b01;
  localparam logic [1:0] DOMAIN_SYSTEM = 2'b11;
  localparam logic [1:0] BAR_NORMAL = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_WRITE_BACK = 4'b1111;
  localparam logic [3:0] CACHE_DEVICE = 4'b0000;
  localparam logic [2:0] SIZE_BEAT = 3'd4;  // 16 bytes
  localparam logic [7:0] LEN_LINE = 8'(LINE_BEATS - 1);

  // ACSNOOP of the snoops the L2 sends
  typedef enum logic [3:0] {
    SNOOP_READ_ONCE      = 4'b0000,
    SNOOP_READ_SHARED    = 4'b0001,
    SNOOP_READ_CLEAN     = 4'b0010,
    SNOOP_READ_NSD       = 4'b0011,
    SNOOP_READ_UNIQUE    = 4'b0111,
    SNOOP_CLEAN_SHARED   = 4'b1000,
    SNOOP_CLEAN_INVALID  = 4'b1001,
    SNOOP_MAKE_INVALID   = 4'b1101
  } snoop_e;

  // CRRESP bits
  localparam int unsigned CR_DATA_TRANSFER = 0;
  localparam int unsigned CR_ERROR = 1;
  localparam int unsigned CR_PASS_DIRTY = 2;
  localparam int unsigned CR_IS_SHARED = 3;
  localparam int unsigned CR_WAS_UNIQUE = 4;
  localparam int unsigned CR_RESP_W = 5;

  // RRESP[3:2] and the error bit of RRESP[1:0] and BRESP
  localparam int unsigned RRESP_IS_SHARED = 3;
  localparam int unsigned RRESP_PASS_DIRTY = 2;
  localparam int unsigned RESP_ERROR = 1;

  // ==========================================================================
  // MISS TYPES AND LINE PIPE
  // ==========================================================================
  typedef enum logic [1:0] {
    MISS_READ,          // ReadNotSharedDirty
    MISS_UNIQUE,        // ReadUnique
    MISS_UPGRADE        // CleanUnique of a line held in S
  } miss_kind_e;

  typedef enum logic [2:0] {
    LP_NONE,
    LP_WALK,
    LP_FILL,
    LP_UPGRADE,
    LP_OWN,
    LP_ILINE,
    LP_ATOMIC,
    LP_SNOOP
  } line_op_e;

  typedef struct packed {
    line_op_e                 op;
    logic [DC_SET_W-1:0]      set;
    logic [DC_WAY_W-1:0]      way;          // FILL victim
    line_addr_t               line;
    logic [MSHR_ID_W-1:0]     mshr;
    logic                     err;
    logic                     shared;
    logic                     dirty;
    miss_kind_e               kind;
    logic                     buf_id;
  } line_stage_t;

endpackage

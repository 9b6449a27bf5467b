// Types and constants local to the instruction decode unit.
package enc_idu_pkg;
  import enc_pkg::*;

  // ==========================================================================
  // SIZES
  // ==========================================================================
  localparam int unsigned IBUF_DEPTH = 4;  // fetch packets
  localparam int unsigned IBUF_IDX_W = 2;
  localparam int unsigned OQ_DEPTH = 8;  // decoded instructions
  localparam int unsigned OQ_IDX_W = 3;
  localparam int unsigned OQ_CNT_W = 4;
  localparam int unsigned CHUNK_HALVES = FETCH_BYTES / 2;
  localparam int unsigned HALF_W = 3;  // halfword index in a chunk
  localparam int unsigned WINDOW_W = 5;  // halfword index in two chunks
  localparam int unsigned DECODE_WIDTH = 3;
  localparam int unsigned CHUNK_W = VADDR_W - 4;

  // ==========================================================================
  // MAJOR OPCODES
  // ==========================================================================
  localparam logic [6:0] OPC_LOAD = 7'b0000011;
  localparam logic [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OPC_MISC_MEM = 7'b0001111;
  localparam logic [6:0] OPC_OP_IMM = 7'b0010011;
  localparam logic [6:0] OPC_AUIPC = 7'b0010111;
  localparam logic [6:0] OPC_OP_IMM_32 = 7'b0011011;
  localparam logic [6:0] OPC_STORE = 7'b0100011;
  localparam logic [6:0] OPC_STORE_FP = 7'b0100111;
  localparam logic [6:0] OPC_AMO = 7'b0101111;
  localparam logic [6:0] OPC_OP = 7'b0110011;
  localparam logic [6:0] OPC_LUI = 7'b0110111;
  localparam logic [6:0] OPC_OP_32 = 7'b0111011;
  localparam logic [6:0] OPC_MADD = 7'b1000011;
  localparam logic [6:0] OPC_MSUB = 7'b1000111;
  localparam logic [6:0] OPC_NMSUB = 7'b1001011;
  localparam logic [6:0] OPC_NMADD = 7'b1001111;
  localparam logic [6:0] OPC_OP_FP = 7'b1010011;
  localparam logic [6:0] OPC_BRANCH = 7'b1100011;
  localparam logic [6:0] OPC_JALR = 7'b1100111;
  localparam logic [6:0] OPC_JAL = 7'b1101111;
  localparam logic [6:0] OPC_SYSTEM = 7'b1110011;

  // ==========================================================================
  // PIPELINE RECORDS
  // ==========================================================================
  // Fetch packet held in the instruction buffer
  typedef struct packed {
    logic [CHUNK_W-1:0]       chunk;        // pc[63:4]
    logic [FETCH_BYTES*8-1:0] data;
    logic [HALF_W-1:0]        first;        // first valid halfword
    logic [HALF_W:0]          last;         // one past the last valid halfword
    exc_t                     exc;
    logic                     pred_taken;
    logic [HALF_W-1:0]        pred_half;    // halfword of the predicted branch
    br_kind_e                 pred_kind;
    vaddr_t                   pred_target;
    bp_meta_t                 meta;
    logic [CHUNK_HALVES-1:0]  sdt_taken;    // surprise-table guess per halfword
    logic                     follows;      // continues the previous packet
    logic                     pmp_cut;      // the next packet starts at a refused granule
  } fetch_entry_t;

  // Instruction extracted at D1, held in the D2 register
  typedef struct packed {
    logic            valid;
    vaddr_t          pc;
    logic [ILEN-1:0] inst;          // after RVC expansion
    logic [ILEN-1:0] raw;           // as fetched
    logic            rvc;
    logic            rvc_illegal;
    logic            pred_taken;
    br_kind_e        pred_kind;
    vaddr_t          pred_target;
    bp_meta_t        meta;
    exc_t            exc;
    logic            exc_tval_hi;
    logic            refetch;       // cut short by a prediction, fetch again
    vaddr_t          pred_pc;       // pc of the packet's predicted branch
  } fetch_inst_t;

  // Decoded instruction in the overflow queue
  typedef struct packed {
    vaddr_t     pc;
    logic       rvc;
    logic       cracked;        // second micro-op valid
    uop_t [1:0] uop;
    logic       serial;
    logic       alone;
    logic       branch;         // takes a branch-queue entry
    br_kind_e   kind;
    logic       pred_taken;     // group ends after it
    vaddr_t     pred_target;
    bp_meta_t   meta;
  } decoded_inst_t;

  // Resources a G2 group takes at dispatch
  typedef struct packed {
    logic [1:0]                 int_dst;
    logic [1:0]                 fp_dst;
    logic [ISU_SIDES-1:0][1:0]  side;
    logic                       branch;
    logic                       branch_side;
    logic [1:0]                 loads;
    logic [1:0]                 stores;
  } group_need_t;

  // ==========================================================================
  // HELPERS
  // ==========================================================================
  function automatic lreg_t xreg(logic [4:0] index);
    return '{is_fp: 1'b0, idx: index};
  endfunction

  function automatic lreg_t freg(logic [4:0] index);
    return '{is_fp: 1'b1, idx: index};
  endfunction

endpackage

// Branch prediction unit types: BTB row format and table geometry.
package enc_bpu_pkg;

  import enc_pkg::*;

  // ==========================================================================
  // BTB GEOMETRY
  // ==========================================================================
  localparam int unsigned BLOCK_OFF_W = 5;
  localparam int unsigned BTB_WAYS = 4;
  localparam int unsigned BTB_SETS = 1024;
  localparam int unsigned BTB_SET_W = 10;
  localparam int unsigned BTB_SLOT_W = 4;  // halfword position inside a block
  localparam int unsigned BTB_TAG_LO = BLOCK_OFF_W + BTB_SET_W;
  localparam int unsigned BTB_TAG_W = 23;
  localparam int unsigned BTB_TARGET_W = 31;  // target bits [31:1]
  localparam int unsigned BTB_ROW_W = 64;

  typedef logic [BTB_SET_W-1:0] btb_set_t;
  typedef logic [BTB_TAG_W-1:0] btb_tag_t;

  // One branch, one way of a set
  typedef struct packed {
    logic                    valid;
    btb_tag_t                tag;
    logic [BTB_SLOT_W-1:0]   slot;
    br_kind_e                kind;
    logic [1:0]              ctr;
    logic [BTB_TARGET_W-1:0] target;
  } btb_entry_t;

  // ==========================================================================
  // FTQ STORAGE
  // ==========================================================================
  // The fields of an FTQ entry that cannot be rebuilt from the others. The
  // queue stays under the size at which an array goes into a macro.
  typedef struct packed {
    vaddr_t                start_pc;
    vaddr_t                end_pc;
    logic                  taken;
    logic                  has_branch;
    logic [BTB_SLOT_W-1:0] branch_slot;
    br_kind_e              branch_kind;
    vaddr_t                target;
    logic [GHIST_W-1:0]    ghist;
    logic [BTB_WAY_W-1:0]  btb_way;
    logic [1:0]            btb_ctr;
  } ftq_slot_t;

  // ==========================================================================
  // UPDATES
  // ==========================================================================
  localparam int unsigned UPDATE_DEPTH = 4;
  localparam int unsigned UPDATE_PTR_W = 2;
  localparam int unsigned WRITE_DEPTH = 2;

  typedef struct packed {
    vaddr_t   pc;
    br_kind_e kind;
    logic     taken;
    vaddr_t   target;
  } btb_update_t;

  typedef struct packed {
    btb_set_t            set;
    logic [BTB_WAYS-1:0] way;    // one-hot
    btb_entry_t          entry;
  } btb_write_t;

  // ==========================================================================
  // HELPERS
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */  // each field takes its own bits of the pc
  function automatic btb_set_t btb_set_of(vaddr_t pc);
    return pc[BTB_TAG_LO-1:BLOCK_OFF_W];
  endfunction

  function automatic btb_tag_t btb_tag_of(vaddr_t pc);
    return pc[BTB_TAG_LO+BTB_TAG_W-1:BTB_TAG_LO];
  endfunction

  function automatic logic [BTB_SLOT_W-1:0] btb_slot_of(vaddr_t pc);
    return pc[BLOCK_OFF_W-1:1];
  endfunction


  function automatic logic btb_taken(btb_entry_t entry);
    return (entry.kind != BRK_COND) || entry.ctr[1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage

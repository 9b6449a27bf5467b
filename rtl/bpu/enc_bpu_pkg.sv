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
  localparam int unsigned BTB_TAG_W = 22;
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
    logic                    rvc;
    logic [1:0]              ctr;
    logic [BTB_TARGET_W-1:0] target;
  } btb_entry_t;

  // ==========================================================================
  // PATTERN TABLE
  // ==========================================================================
  localparam int unsigned PHT_ENTRIES = 1024;
  localparam int unsigned PHT_IDX_W = 10;
  localparam int unsigned PHT_TAG_W = 8;
  localparam int unsigned PHT_ROW_W = 15;

  typedef logic [PHT_IDX_W-1:0] pht_idx_t;
  typedef logic [PHT_TAG_W-1:0] pht_tag_t;

  typedef struct packed {
    logic                  valid;
    pht_tag_t              tag;
    logic [BTB_SLOT_W-1:0] slot;
    logic [1:0]            ctr;
  } pht_entry_t;

  typedef struct packed {
    pht_idx_t   idx;
    pht_entry_t entry;
  } pht_write_t;

  // ==========================================================================
  // CHANGING-TARGET BUFFER
  // ==========================================================================
  localparam int unsigned CTB_ENTRIES = 256;
  localparam int unsigned CTB_IDX_W = 8;
  localparam int unsigned CTB_TAG_W = 8;
  localparam int unsigned CTB_ROW_W = 44;

  typedef logic [CTB_IDX_W-1:0] ctb_idx_t;
  typedef logic [CTB_TAG_W-1:0] ctb_tag_t;

  typedef struct packed {
    logic                    valid;
    ctb_tag_t                tag;
    logic [BTB_SLOT_W-1:0]   slot;
    logic [BTB_TARGET_W-1:0] target;
  } ctb_entry_t;

  typedef struct packed {
    ctb_idx_t   idx;
    ctb_entry_t entry;
  } ctb_write_t;

  // ==========================================================================
  // SURPRISE-DIRECTION TABLE
  // ==========================================================================
  localparam int unsigned SDT_ROWS = 512;  // 8,192 bits, one per halfword
  localparam int unsigned SDT_ROW_IDX_W = 9;
  localparam int unsigned SDT_ROW_W = 16;
  localparam int unsigned SDT_QUEUE_DEPTH = 2;

  typedef logic [SDT_ROW_IDX_W-1:0] sdt_row_idx_t;

  typedef struct packed {
    sdt_row_idx_t          row;
    logic [BTB_SLOT_W-1:0] column;
    logic                  taken;
  } sdt_update_t;

  // ==========================================================================
  // FTQ STORAGE
  // ==========================================================================
  // The fields of an FTQ entry that cannot be rebuilt from the others, with
  // the end rebuilt from the branch length and bit 0 of every address left
  // out. The queue stays at the size up to which an array stays in flops.
  typedef struct packed {
    logic [VADDR_W-1:1]    start_pc;
    logic                  taken;
    logic                  has_branch;
    logic [BTB_SLOT_W-1:0] branch_slot;
    logic                  branch_rvc;
    br_kind_e              branch_kind;
    logic [VADDR_W-1:1]    target;
    logic [GHIST_W-1:0]    ghist;
    logic [BTB_WAY_W-1:0]  btb_way;
    logic [1:0]            btb_ctr;
    logic                  cond_first;
    logic [BTB_SLOT_W-1:0] cond_first_slot;
    logic                  pht_hit;
    logic [BTB_SLOT_W-1:0] pht_slot;
    logic [1:0]            pht_ctr;
    logic                  ctb_hit;
    logic [SDT_ROW_W-1:0]  sdt_taken;
    logic [RAS_PTR_W-1:0]  ras_ptr;
    logic [RAS_PTR_W-1:0]  ras_alloc;
    logic [VADDR_W-1:1]    ras_top;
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
    logic     rvc;
    logic     taken;
    logic     surprise;  // not taken, though the surprise table said taken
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

  function automatic pht_idx_t pht_idx_of(vaddr_t pc, logic [GHIST_W-1:0] hist);
    return pc[BTB_TAG_LO-1:BLOCK_OFF_W] ^ hist[PHT_IDX_W-1:0];
  endfunction

  function automatic pht_tag_t pht_tag_of(vaddr_t pc, logic [GHIST_W-1:0] hist);
    return pc[BTB_TAG_LO+PHT_TAG_W-1:BTB_TAG_LO] ^ hist[GHIST_W-1:GHIST_W-PHT_TAG_W];
  endfunction

  function automatic ctb_idx_t ctb_idx_of(vaddr_t pc, logic [GHIST_W-1:0] hist);
    return pc[BLOCK_OFF_W+CTB_IDX_W-1:BLOCK_OFF_W] ^ hist[CTB_IDX_W-1:0];
  endfunction

  function automatic ctb_tag_t ctb_tag_of(vaddr_t pc, logic [GHIST_W-1:0] hist);
    return pc[BLOCK_OFF_W+CTB_IDX_W+CTB_TAG_W-1:BLOCK_OFF_W+CTB_IDX_W]
           ^ hist[GHIST_W-1:GHIST_W-CTB_TAG_W];
  endfunction

  function automatic sdt_row_idx_t sdt_row_of(vaddr_t pc);
    return pc[BLOCK_OFF_W+SDT_ROW_IDX_W-1:BLOCK_OFF_W];
  endfunction

  // History before a branch of a block, then with its own direction
  function automatic logic [GHIST_W-1:0] ghist_repair(bp_meta_t meta, vaddr_t br_pc, br_kind_e kind,
                                                      logic taken);
    logic [GHIST_W-1:0] hist;

    hist = meta.ghist;
    if (meta.cond_first && (btb_slot_of(br_pc) > meta.cond_first_slot)) begin
      hist = {hist[GHIST_W-2:0], 1'b0};
    end
    if (kind == BRK_COND) begin
      hist = {hist[GHIST_W-2:0], taken};
    end
    return hist;
  endfunction

  function automatic vaddr_t return_addr(vaddr_t br_pc, logic rvc);
    return br_pc + (rvc ? 64'd2 : 64'd4);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage

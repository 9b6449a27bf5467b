// Local types of the completion table: entry, exception record and head states.
package enc_gct_pkg;

  import enc_pkg::*;

  localparam int unsigned FINISH_BUSES = NUM_FX_PIPES + NUM_LS_PIPES + 1;

  // ==========================================================================
  // ENTRY
  // ==========================================================================
  typedef struct packed {
    logic       first;
    logic [3:0] pc_offset;
    logic       rvc;
    logic       dst_valid;
    lreg_t      dst;
    preg_t      pdst;
    logic       is_load;
    logic       is_store;
  } gct_slot_t;

  typedef struct packed {
    logic [3:0]             length;
    logic                   serial;
    logic                   has_branch;
    bq_id_t                 bq_id;
    gct_slot_t [SLOTS-1:0]  slot;
  } gct_entry_t;

  // ==========================================================================
  // OLDEST EXCEPTION
  // ==========================================================================
  typedef struct packed {
    logic              valid;
    gct_tag_t          gct;
    logic [SLOT_W-1:0] slot;
    exc_cause_e        cause;
    xlen_t             tval;
    logic              tval_is_pc;  // fetch faults and EBREAK report the pc
    logic              tval_hi;     // second half of a straddling instruction
    logic              scalar;      // ordering violation inside one group
    hyp_trap_t         htrap;       // guest trap values of a load or store fault
  } exc_record_t;

  // ==========================================================================
  // TRAP TARGETS
  // ==========================================================================
  typedef enum logic [1:0] {
    TRAP_M,
    TRAP_HS,
    TRAP_VS
  } trap_target_e;

  // ==========================================================================
  // HEAD STATES
  // ==========================================================================
  typedef enum logic [1:0] {
    HEAD_RUN,
    HEAD_FENCE_I,
    HEAD_SFENCE,
    HEAD_FLUSH
  } head_state_e;

  // Tag between head (inclusive) and tail (exclusive). The tail is not a
  // live tag: with a full table it shares the head's index, and the age
  // compare against it fails there, so a full table is taken separately.
  function automatic logic in_flight(gct_tag_t tag, gct_tag_t head, gct_tag_t tail);
    logic full;
    full = (head.idx == tail.idx) && (head.wrap != tail.wrap);
    return !gct_older(tag, head) && (gct_older(tag, tail) || (full && tag != tail));
  endfunction

  // True when a should replace b as the oldest exception
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic exc_replaces(exc_record_t a, exc_record_t b);
    if (!a.valid) return 1'b0;
    if (!b.valid) return 1'b1;
    if (a.gct == b.gct) return a.slot < b.slot;
    return gct_older(a.gct, b.gct);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage

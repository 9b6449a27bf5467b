// Types shared by the fixed-point unit and its pipes.
package enc_fxu_pkg;

  import enc_pkg::*;

  // ==========================================================================
  // REGISTER FILE PORTS
  // ==========================================================================
  // Write ports FX0, FX1, LS0, LS1, FP in that order
  localparam int unsigned NUM_INT_WR = 5;
  localparam int unsigned WR_FX0 = 0;
  localparam int unsigned WR_LS0 = 2;
  localparam int unsigned WR_FP = 4;

  // Read ports: two per FX pipe (A then B), one per LS pipe, one for FP
  localparam int unsigned NUM_INT_RD = 7;
  localparam int unsigned RD_FX0_A = 0;
  localparam int unsigned RD_FX0_B = 1;
  localparam int unsigned RD_LS0 = 4;
  localparam int unsigned RD_FP = 6;

  // ==========================================================================
  // PIPE PAYLOADS
  // ==========================================================================
  // Identity of an op travelling down the multiplier or divider
  typedef struct packed {
    gct_tag_t          gct;
    logic [SLOT_W-1:0] slot;
    logic              dst_valid;
    preg_t             pdst;
  } fxu_tag_t;

  // Contents of a WB register: one finish and at most one register write
  typedef struct packed {
    logic              valid;
    logic              write;
    preg_t             pdst;
    xlen_t             data;
    gct_tag_t          gct;
    logic [SLOT_W-1:0] slot;
    exc_t              exc;
    xlen_t             tval;
    logic              taken;
    vaddr_t            next_pc;
  } fxu_result_t;

  // ==========================================================================
  // AGE HELPERS
  // ==========================================================================
  // An op is removed by a redirect when it is in a younger group or in a
  // younger slot of the branch's own group.
  // verilator lint_off UNUSEDSIGNAL
  // Only the tag, slot and valid of the redirect take part in the compare
  function automatic logic uop_younger(gct_tag_t gct, logic [SLOT_W-1:0] slot, redirect_t redirect);
    return redirect.valid &&
        (gct_older(redirect.gct, gct) || ((gct == redirect.gct) && (slot > redirect.slot)));
  endfunction

  function automatic logic uop_older(gct_tag_t gct_a, logic [SLOT_W-1:0] slot_a, gct_tag_t gct_b,
                                     logic [SLOT_W-1:0] slot_b);
    return gct_older(gct_a, gct_b) || ((gct_a == gct_b) && (slot_a < slot_b));
  endfunction

endpackage

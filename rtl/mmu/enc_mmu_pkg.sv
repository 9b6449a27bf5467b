// Memory management unit types for the PMP registers and checks.
package enc_mmu_pkg;

  import enc_pkg::*;

  // pmpaddr holds address bits 55:2 as the privileged specification gives
  // them for RV64; only bits 47:2 of an access are ever nonzero.
  localparam int unsigned PMP_ADDR_W = 54;

  typedef enum logic [1:0] {
    PMP_OFF   = 2'd0,
    PMP_TOR   = 2'd1,
    PMP_NA4   = 2'd2,
    PMP_NAPOT = 2'd3
  } pmp_mode_e;

  typedef struct packed {
    logic       lock;
    logic [1:0] reserved;
    pmp_mode_e  mode;
    logic       x;
    logic       w;
    logic       r;
  } pmp_cfg_t;

  // Kind of access checked
  typedef enum logic [1:0] {
    ACCESS_READ,
    ACCESS_WRITE,
    ACCESS_EXEC
  } access_e;

endpackage

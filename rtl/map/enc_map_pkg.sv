// Default sizes of the register mapper.
package enc_map_pkg;

  // ==========================================================================
  // SIZES
  // ==========================================================================
  localparam int unsigned ARCH_REGS = 32;
  localparam int unsigned SNAP_ROWS = 64;  // register-file macro depth

endpackage

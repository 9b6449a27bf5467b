`verilator_config
// The shared package carries constants for every unit; each build uses some.
lint_off -rule UNUSEDPARAM -file "*/enc_pkg.sv"

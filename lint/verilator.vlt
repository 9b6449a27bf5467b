`verilator_config
// The shared package carries constants for every unit; each build uses some.
lint_off -rule UNUSEDPARAM -file "*/enc_pkg.sv"
// The synchronizer's last stage is the asynchronous reset of every other flop.
lint_off -rule SYNCASYNCNET -file "*/enc_rst_sync.sv"

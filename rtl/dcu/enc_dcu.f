rtl/dcu/enc_dcu_pkg.sv
rtl/dcu/enc_dcu_data.sv
rtl/dcu/enc_dcu_array.sv
rtl/dcu/enc_dcu_mshr.sv
rtl/dcu/enc_dcu_evict.sv
rtl/dcu/enc_dcu_load.sv
rtl/dcu/enc_dcu_atomic.sv
rtl/dcu/enc_dcu_io.sv
rtl/dcu/enc_dcu_snoop.sv
rtl/dcu/enc_dcu_line.sv
rtl/dcu/enc_dcu_state.sv
rtl/dcu/enc_dcu_bus.sv
rtl/dcu/enc_dcu.sv

dv/unit/lsu/lsu_model_pkg.sv
dv/unit/lsu/lsu_dcache_model.sv
dv/unit/lsu/tb_lsu.sv
dv/unit/lsu/tb_lsu_bus_error.sv

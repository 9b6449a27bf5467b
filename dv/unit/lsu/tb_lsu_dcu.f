+define+LSU_REAL_DCU
dv/unit/lsu/lsu_model_pkg.sv
dv/unit/lsu/lsu_axi_memory.sv
dv/unit/lsu/lsu_dcu_system.sv
dv/unit/lsu/tb_lsu.sv
dv/unit/lsu/tb_lsu_dcu.sv

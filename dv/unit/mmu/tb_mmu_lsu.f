dv/unit/lsu/lsu_model_pkg.sv
dv/unit/lsu/lsu_axi_memory.sv
dv/unit/lsu/lsu_dcu_system.sv
dv/unit/mmu/tb_mmu_lsu.sv

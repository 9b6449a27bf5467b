+define+MMU_LSU_MODEL_DCACHE
dv/unit/lsu/lsu_model_pkg.sv
dv/unit/lsu/lsu_dcache_model.sv
dv/unit/mmu/tb_mmu_lsu.sv
dv/unit/mmu/tb_mmu_lsu_err.sv

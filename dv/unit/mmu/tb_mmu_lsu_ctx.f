dv/unit/lsu/lsu_model_pkg.sv
dv/unit/lsu/lsu_dcache_model.sv
dv/unit/lsu/tb_lsu.sv
dv/unit/mmu/tb_mmu_lsu_ctx.sv

dv/unit/mmu/tb_mmu_nested.sv

dv/unit/mmu/tb_mmu.sv

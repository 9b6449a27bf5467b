dv/unit/mmu/tb_mmu_guest.sv

dv/unit/mmu/tb_mmu_piece.sv

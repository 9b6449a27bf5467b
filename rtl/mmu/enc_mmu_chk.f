rtl/mmu/enc_mmu_chk.sv

rtl/mmu/enc_mmu_pkg.sv
rtl/mmu/enc_mmu_pmp_check.sv
rtl/mmu/enc_mmu.sv

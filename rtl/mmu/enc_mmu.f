rtl/mmu/enc_mmu_pkg.sv
rtl/mmu/enc_mmu_pmp_check.sv
rtl/mmu/enc_mmu_dtlb.sv
rtl/mmu/enc_mmu_stlb.sv
rtl/mmu/enc_mmu_l2tlb.sv
rtl/mmu/enc_mmu_ptec.sv
rtl/mmu/enc_mmu_walker.sv
rtl/mmu/enc_mmu_miss.sv
rtl/mmu/enc_mmu_fence.sv
rtl/mmu/enc_mmu.sv

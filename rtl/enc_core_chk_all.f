-f rtl/bpu/enc_bpu_chk.f
-f rtl/ifu/enc_ifu_chk.f
-f rtl/idu/enc_idu_chk.f
-f rtl/map/enc_map_chk.f
-f rtl/isu/enc_isu_chk.f
-f rtl/gct/enc_gct_chk.f
-f rtl/fxu/enc_fxu_chk.f
-f rtl/fpu/enc_fpu_chk.f
-f rtl/lsu/enc_lsu_chk.f
-f rtl/mmu/enc_mmu_chk.f
-f rtl/dcu/enc_dcu_chk.f
-f rtl/enc_core_chk.f

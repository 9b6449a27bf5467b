-f rtl/common/enc_common.f
-f rtl/bpu/enc_bpu.f
-f rtl/ifu/enc_ifu.f
-f rtl/idu/enc_idu.f
-f rtl/map/enc_map.f
-f rtl/isu/enc_isu.f
-f rtl/gct/enc_gct.f
-f rtl/fxu/enc_fxu.f
-f rtl/fpu/enc_fpu.f
-f rtl/lsu/enc_lsu.f
-f rtl/mmu/enc_mmu.f
-f rtl/dcu/enc_dcu.f
rtl/enc_core.sv

rtl/ifu/enc_ifu_pkg.sv
rtl/ifu/enc_ifu_array.sv
rtl/ifu/enc_ifu_miss.sv
rtl/ifu/enc_ifu_itlb.sv
rtl/ifu/enc_ifu_prefetch.sv
rtl/ifu/enc_ifu_fence.sv
rtl/ifu/enc_ifu_f1.sv
rtl/ifu/enc_ifu_f2.sv
rtl/ifu/enc_ifu.sv

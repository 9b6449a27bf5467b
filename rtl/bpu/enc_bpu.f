rtl/bpu/enc_bpu_pkg.sv
rtl/bpu/enc_bpu_ftq.sv
rtl/bpu/enc_bpu_train.sv
rtl/bpu/enc_bpu_pht.sv
rtl/bpu/enc_bpu_ctb.sv
rtl/bpu/enc_bpu_sdt.sv
rtl/bpu/enc_bpu_ras.sv
rtl/bpu/enc_bpu_b1.sv
rtl/bpu/enc_bpu_b2.sv
rtl/bpu/enc_bpu.sv

rtl/bpu/enc_bpu_chk.sv
rtl/bpu/enc_bpu_sdt_chk.sv
rtl/bpu/enc_bpu_ftq_chk.sv

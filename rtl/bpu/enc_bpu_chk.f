rtl/bpu/enc_bpu_chk.sv

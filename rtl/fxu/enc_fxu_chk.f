rtl/fxu/enc_fxu_chk.sv

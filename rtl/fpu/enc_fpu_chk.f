rtl/fpu/enc_fpu_chk.sv

rtl/fpu/enc_fpu_misc.sv
rtl/fpu/enc_fpu.sv

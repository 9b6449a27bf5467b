rtl/fpu/enc_fpu_pkg.sv
rtl/fpu/enc_fpu_round.sv
rtl/fpu/enc_fpu_misc.sv
rtl/fpu/enc_fpu_cvt.sv
rtl/fpu/enc_fpu_int_round.sv
rtl/fpu/enc_fpu_multiplier.sv
rtl/fpu/enc_fpu_fma.sv
rtl/fpu/enc_fpu_divsqrt.sv
rtl/fpu/enc_fpu.sv

rtl/fxu/enc_fxu_pkg.sv
rtl/fxu/enc_fxu_alu.sv
rtl/fxu/enc_fxu_mul.sv
rtl/fxu/enc_fxu_div.sv
rtl/fxu/enc_fxu_finish_queue.sv
rtl/fxu/enc_fxu_rf.sv
rtl/fxu/enc_fxu_pc.sv
rtl/fxu/enc_fxu_ex.sv
rtl/fxu/enc_fxu_wb.sv
rtl/fxu/enc_fxu.sv

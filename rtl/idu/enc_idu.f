rtl/idu/enc_idu_pkg.sv
rtl/idu/enc_idu_expand.sv
rtl/idu/enc_idu_decode_fp.sv
rtl/idu/enc_idu_decode.sv
rtl/idu/enc_idu_fetch_buffer.sv
rtl/idu/enc_idu_overflow_queue.sv
rtl/idu/enc_idu_group.sv
rtl/idu/enc_idu.sv

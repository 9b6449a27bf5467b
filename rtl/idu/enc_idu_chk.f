rtl/idu/enc_idu_chk.sv
rtl/idu/enc_idu_fetch_buffer_chk.sv

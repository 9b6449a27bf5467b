rtl/idu/enc_idu_chk.sv

rtl/lsu/enc_lsu_chk.sv

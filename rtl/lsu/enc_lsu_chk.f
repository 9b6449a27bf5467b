rtl/lsu/enc_lsu_chk.sv
rtl/lsu/enc_lsu_walk_chk.sv
rtl/lsu/enc_lsu_sta_retry_chk.sv
rtl/lsu/enc_lsu_sq_chk.sv

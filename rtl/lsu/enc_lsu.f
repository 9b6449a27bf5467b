rtl/lsu/enc_lsu_pkg.sv
rtl/lsu/enc_lsu_dep.sv
rtl/lsu/enc_lsu_pipe_addr.sv
rtl/lsu/enc_lsu_pipe_access.sv
rtl/lsu/enc_lsu_pipe_result.sv
rtl/lsu/enc_lsu_pipe.sv
rtl/lsu/enc_lsu_lq.sv
rtl/lsu/enc_lsu_sq.sv
rtl/lsu/enc_lsu_walk.sv
rtl/lsu/enc_lsu_head.sv
rtl/lsu/enc_lsu_sta_retry.sv
rtl/lsu/enc_lsu.sv

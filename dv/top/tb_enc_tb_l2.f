dv/top/enc_tb_pkg.sv
dv/top/enc_tb_l2.sv
dv/top/tb_enc_tb_l2.sv

dv/unit/isu/enc_isu_ref_pkg.sv
dv/unit/isu/tb_isu_rand_chk.sv
dv/unit/isu/tb_isu_rand.sv

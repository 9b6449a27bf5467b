dv/unit/bpu/enc_bpu_model_pkg.sv
dv/unit/bpu/tb_bpu_rand.sv

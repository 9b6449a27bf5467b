dv/unit/map/enc_gct_hyp_model_pkg.sv
dv/unit/map/tb_gct_hyp.sv

dv/unit/fxu/tb_fxu.sv

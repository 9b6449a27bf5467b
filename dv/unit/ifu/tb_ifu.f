dv/unit/ifu/tb_ifu.sv

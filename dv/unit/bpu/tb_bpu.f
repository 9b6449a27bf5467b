dv/unit/bpu/tb_bpu.sv

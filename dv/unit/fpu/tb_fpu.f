dv/unit/fpu/tb_fpu.sv

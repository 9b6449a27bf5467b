dv/unit/bpu/tb_bpu_wrap.sv

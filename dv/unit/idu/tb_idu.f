dv/unit/idu/tb_idu.sv

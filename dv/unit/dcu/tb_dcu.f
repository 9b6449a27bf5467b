dv/unit/dcu/tb_dcu_l2.sv
dv/unit/dcu/tb_dcu.sv

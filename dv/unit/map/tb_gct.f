dv/unit/map/tb_gct.sv

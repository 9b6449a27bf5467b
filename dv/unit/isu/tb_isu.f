dv/unit/isu/tb_isu_pkg.sv
dv/unit/isu/tb_isu.sv

dv/unit/map/map_model_pkg.sv
dv/unit/map/tb_map.sv

rtl/map/enc_map_pkg.sv
rtl/map/enc_map_freelist.sv
rtl/map/enc_map.sv

rtl/map/enc_map_chk.sv

rtl/enc_pkg.sv
rtl/common/enc_rst_sync.sv
rtl/common/enc_ram_1p.sv
rtl/common/enc_ram_1p_tiles.sv
rtl/common/enc_ram_1r1w.sv
rtl/common/enc_ram_1r1w_tiles.sv
rtl/common/enc_ram_1p_be.sv

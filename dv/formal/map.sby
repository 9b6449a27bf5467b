[tasks]
invariants
owners
cover

[options]
invariants: mode prove
invariants: depth 1
owners: mode prove
owners: depth 1
cover: mode cover
cover: depth 12

[engines]
smtbmc boolector

[script]
invariants: read_slang --top enc_map_formal enc_pkg.sv enc_map_pkg.sv enc_ram_1r1w.sv enc_map_freelist.sv enc_map.sv enc_map_formal.sv
cover: read_slang --top enc_map_formal enc_pkg.sv enc_map_pkg.sv enc_ram_1r1w.sv enc_map_freelist.sv enc_map.sv enc_map_formal.sv
owners: read_slang -D MAP_OWNERS --top enc_map_formal enc_pkg.sv enc_map_pkg.sv enc_ram_1r1w.sv enc_map_freelist.sv enc_map.sv enc_map_formal.sv
prep -top enc_map_formal

[files]
../../rtl/enc_pkg.sv
../../rtl/common/enc_ram_1r1w.sv
../../rtl/map/enc_map_pkg.sv
../../rtl/map/enc_map_freelist.sv
../../rtl/map/enc_map.sv
enc_map_formal.sv

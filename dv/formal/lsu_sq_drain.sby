[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang --top enc_lsu_sq_drain_formal enc_pkg.sv enc_lsu_pkg.sv enc_lsu_sq.sv enc_lsu_sq_drain_formal.sv
prep -top enc_lsu_sq_drain_formal

[files]
../../rtl/enc_pkg.sv
../../rtl/lsu/enc_lsu_pkg.sv
../../rtl/lsu/enc_lsu_sq.sv
enc_lsu_sq_drain_formal.sv

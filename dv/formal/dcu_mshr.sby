[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang --top enc_dcu_mshr_formal enc_pkg.sv enc_dcu_pkg.sv enc_dcu_mshr.sv enc_dcu_mshr_formal.sv
prep -top enc_dcu_mshr_formal

[files]
../../rtl/enc_pkg.sv
../../rtl/dcu/enc_dcu_pkg.sv
../../rtl/dcu/enc_dcu_mshr.sv
enc_dcu_mshr_formal.sv

[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang --top enc_bpu_ftq_formal enc_pkg.sv enc_bpu_pkg.sv enc_bpu_ftq.sv enc_bpu_ftq_formal.sv
prep -top enc_bpu_ftq_formal

[files]
../../rtl/enc_pkg.sv
../../rtl/bpu/enc_bpu_pkg.sv
../../rtl/bpu/enc_bpu_ftq.sv
enc_bpu_ftq_formal.sv

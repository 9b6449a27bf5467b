[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang --top enc_bpu_sdt_formal enc_pkg.sv enc_bpu_pkg.sv enc_ram_1r1w_free.sv enc_bpu_sdt.sv enc_bpu_sdt_formal.sv
prep -top enc_bpu_sdt_formal

[files]
../../rtl/enc_pkg.sv
../../rtl/bpu/enc_bpu_pkg.sv
../../rtl/bpu/enc_bpu_sdt.sv
enc_ram_1r1w_free.sv
enc_bpu_sdt_formal.sv

[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang --top enc_gct_formal enc_pkg.sv enc_gct_pkg.sv enc_gct_csr_free.sv enc_gct_exc_free.sv enc_gct_table.sv enc_gct_head.sv enc_gct.sv enc_gct_formal.sv
prep -top enc_gct_formal

[files]
../../rtl/enc_pkg.sv
../../rtl/gct/enc_gct_pkg.sv
../../rtl/gct/enc_gct_table.sv
../../rtl/gct/enc_gct_head.sv
../../rtl/gct/enc_gct.sv
enc_gct_csr_free.sv
enc_gct_exc_free.sv
enc_gct_formal.sv

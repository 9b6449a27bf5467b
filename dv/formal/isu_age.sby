[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang --top enc_isu_age_formal enc_pkg.sv enc_isu_pkg.sv enc_isu_age.sv enc_isu_age_formal.sv
prep -top enc_isu_age_formal

[files]
../../rtl/enc_pkg.sv
../../rtl/isu/enc_isu_pkg.sv
../../rtl/isu/enc_isu_age.sv
enc_isu_age_formal.sv

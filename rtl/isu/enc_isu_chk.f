rtl/isu/enc_isu_chk.sv
rtl/isu/enc_isu_side_chk.sv
rtl/isu/enc_isu_age_chk.sv

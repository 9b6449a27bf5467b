rtl/isu/enc_isu_chk.sv

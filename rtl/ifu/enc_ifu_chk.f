rtl/ifu/enc_ifu_chk.sv

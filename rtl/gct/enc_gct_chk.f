rtl/gct/enc_gct_chk.sv

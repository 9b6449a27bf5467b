rtl/enc_core_chk.sv

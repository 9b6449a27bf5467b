rtl/dcu/enc_dcu_chk.sv

dv/unit/ifu/tb_ifu_btb_length.sv

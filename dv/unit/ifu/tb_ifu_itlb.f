dv/unit/ifu/tb_ifu_itlb.sv

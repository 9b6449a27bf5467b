dv/unit/ifu/tb_ifu_itlb_guest.sv

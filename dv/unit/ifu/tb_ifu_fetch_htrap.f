dv/unit/ifu/tb_ifu_fetch_htrap.sv

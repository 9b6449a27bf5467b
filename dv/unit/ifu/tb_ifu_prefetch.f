dv/unit/ifu/tb_ifu_prefetch.sv

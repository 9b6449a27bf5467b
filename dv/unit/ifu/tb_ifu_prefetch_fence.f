dv/unit/ifu/tb_ifu_prefetch_fence.sv

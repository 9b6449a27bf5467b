dv/unit/bpu/tb_bpu_sdt_probe.sv
dv/unit/bpu/tb_bpu_sdt.sv

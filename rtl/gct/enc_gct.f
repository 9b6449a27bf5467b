rtl/gct/enc_gct_pkg.sv
rtl/gct/enc_gct_csr_irq.sv
rtl/gct/enc_gct_csr_counter.sv
rtl/gct/enc_gct_csr_status.sv
rtl/gct/enc_gct_hcsr.sv
rtl/gct/enc_gct_csr.sv
rtl/gct/enc_gct_exc.sv
rtl/gct/enc_gct_table.sv
rtl/gct/enc_gct_head.sv
rtl/gct/enc_gct.sv

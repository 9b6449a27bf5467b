rtl/isu/enc_isu_pkg.sv
rtl/isu/enc_isu_age.sv
rtl/isu/enc_isu_side.sv
rtl/isu/enc_isu_ready.sv
rtl/isu/enc_isu_wake.sv
rtl/isu/enc_isu_bq.sv
rtl/isu/enc_isu_payload.sv
rtl/isu/enc_isu.sv

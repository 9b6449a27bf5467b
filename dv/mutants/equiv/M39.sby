[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang --top enc_m39_miter enc_pkg.sv enc_mmu_pkg.sv enc_m39_pmp_check.sv enc_mmu_walker.sv enc_mmu_walker_m39.sv enc_m39_miter.sv
prep -top enc_m39_miter
async2sync
opt -full
techmap
opt -fast
setundef -zero

[files]
enc_pkg.sv
enc_mmu_pkg.sv
enc_m39_pmp_check.sv
enc_mmu_walker.sv
enc_mmu_walker_m39.sv
enc_m39_miter.sv

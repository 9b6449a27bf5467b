# M03: enc_lsu_lq with the alloc_count cast at LSQ_IDX_W-1 bits against the
# original. alloc_count_i is 2 bits wide and both casts zero-extend it.
# Run from build/mut2/ after the mutant copy build/mut2/M03/ is made:
#   eqy -j 2 -f -d eqy_M03 ../../dv/mutants/equiv/M03.eqy

[gold]
read_slang ../../rtl/enc_pkg.sv ../../rtl/lsu/enc_lsu_pkg.sv ../../rtl/lsu/enc_lsu_lq.sv --top enc_lsu_lq
prep -top enc_lsu_lq
memory_map
async2sync

[gate]
read_slang ../../rtl/enc_pkg.sv ../../rtl/lsu/enc_lsu_pkg.sv M03/rtl/lsu/enc_lsu_lq.sv --top enc_lsu_lq
prep -top enc_lsu_lq
memory_map
async2sync

[strategy sat]
use sat
depth 2

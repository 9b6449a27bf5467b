# M03 changes one expression of enc_lsu_lq, the count cast in the tail
# update, and leaves every other line as it is. This proves that the two
# forms of that expression give the same tail for every tail and count, so
# the mutant computes the same function as the original.
# Run from the top of the tree: yosys -q dv/mutants/equiv/M03_cast.ys
read_slang rtl/enc_pkg.sv rtl/lsu/enc_lsu_pkg.sv dv/mutants/equiv/enc_m03_cast.sv --top enc_m03_cast
prep -top enc_m03_cast
flatten
sat -prove same_o 1 -verify -show-inputs -show-outputs

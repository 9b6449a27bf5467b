# Mutant runs: each row of the table on a copy of the tree in build/.
# MUTANT_UNITS limits the run to units whose own tests pass.
MUTANT_UNITS ?= bpu ifu idu map isu gct fxu fpu lsu mmu dcu

.PHONY: mutants
mutants: mutants-equiv
	@$(MAKE) --no-print-directory -j$(DV_JOBS) dv-programs
	$(DV_PYTHON) dv/mutants/run.py --sim "$(SIM_RUN)" --units "$(MUTANT_UNITS)" \
	  --programs $(DV_PROG) --work $(DV_BUILD)/mutants --jobs $(DV_JOBS)

# M03 changes one expression of the load queue, proved equal to the original.
# M39 changes a reset value of the walker, and the walker and its mutated
# copy are proved to give the same outputs in every cycle.
M39_DIR := $(DV_BUILD)/mutants/equiv/M39

.PHONY: mutants-equiv
mutants-equiv:
	yosys -q dv/mutants/equiv/M03_cast.ys
	@rm -rf $(M39_DIR) && mkdir -p $(M39_DIR)
	cp rtl/enc_pkg.sv rtl/mmu/enc_mmu_pkg.sv rtl/mmu/enc_mmu_walker.sv dv/mutants/equiv/enc_m39_pmp_check.sv \
	  dv/mutants/equiv/enc_m39_miter.sv dv/mutants/equiv/M39.sby $(M39_DIR)
	$(DV_PYTHON) dv/mutants/equiv/make_mutant.py M39 rtl/mmu/enc_mmu_walker.sv enc_mmu_walker_m39 \
	  > $(M39_DIR)/enc_mmu_walker_m39.sv
	cd $(M39_DIR) && sby -f M39.sby > M39.log 2>&1 || { tail -20 M39.log; exit 1; }

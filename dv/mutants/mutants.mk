# Mutant runs: each row of the table on a copy of the tree in build/.
# MUTANT_UNITS limits the run to units whose own tests pass.
MUTANT_UNITS ?= bpu ifu idu map isu gct fxu fpu lsu mmu dcu

.PHONY: mutants
mutants: mutants-equiv
	@$(MAKE) --no-print-directory -j$(DV_JOBS) dv-programs
	$(DV_PYTHON) dv/mutants/run.py --sim "$(SIM_RUN)" --units "$(MUTANT_UNITS)" \
	  --programs $(DV_PROG) --work $(DV_BUILD)/mutants --jobs $(DV_JOBS)

# M03 changes one expression of the load queue, proved equal to the original
.PHONY: mutants-equiv
mutants-equiv:
	yosys -q dv/mutants/equiv/M03_cast.ys

COV_DIR       := $(BUILD)/coverage
COV_DATA      := $(COV_DIR)/data
COV_TIMEOUT   ?= 1800

# The figures come from the top-level runs of make test. COV_UNITS=1 adds
# the unit tests, built and run again under Verilator, for a few more points
# in some units at the cost of 18 more builds.
COV_UNITS     ?=

# The unit testbenches run for seconds, so their C++ is compiled without
# optimisation, which halves the build time.
COV_VERILATOR := verilator --main --exe --timing --assert --coverage-line --coverage-user \
                 -Wno-fatal -Wno-lint -Wno-style -Wno-ZERODLY
COV_UNIT_OPT  ?= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

# The unit runs start as the top-level runs do (see dv/top/top.mk)
COV_START     := +verilator+seed+$(SEED) +verilator+rand+reset+1

.PHONY: coverage cov-build cov-units cov-top cov-report

# ============================================================================
# UNIT TESTS
# ============================================================================
# Each unit test gets its own build, except the load-store wrappers that
# only choose the default of +TEST: they run on the build of tb_lsu.
COV_LSU_SHARED := $(filter-out tb_lsu tb_lsu_dcu,$(filter tb_lsu%,$(UNIT_TESTS)))
COV_BUILDS     := $(filter-out $(COV_LSU_SHARED),$(UNIT_TESTS))

cov_build_of   = $(if $(filter $(1),$(COV_LSU_SHARED)),tb_lsu,$(1))
cov_lsu_test   = $(shell sed -n 's/.*DEFAULT_TEST *("\([a-z0-9_]*\)").*/\1/p' \
                   $(filter %/$(1).sv,$(wildcard dv/unit/lsu/*.sv)))
cov_plusargs   = $(if $(filter $(1),$(COV_LSU_SHARED)),+TEST=$(call cov_lsu_test,$(1)))

# Verilator writes the C++, and a sub-make compiles it in this make's job
# slots
define COV_BUILD_RULE
$(COV_DIR)/unit/$(1)/V$(1): $(wildcard rtl/*.sv rtl/*/*.sv rtl/*/*.f dv/unit/*/*.sv dv/unit/*/*.f)
	@rm -rf $(COV_DIR)/unit/$(1)
	@mkdir -p $(COV_DIR)/unit/$(1)
	@{ $(COV_VERILATOR) --top-module $(1) -Mdir $(COV_DIR)/unit/$(1) $(call unit_rtl,$(1)) \
	     -f $(filter %/$(1).f,$(UNIT_TB_F)) \
	   && $(MAKE) --no-print-directory -C $(COV_DIR)/unit/$(1) -f V$(1).mk $(COV_UNIT_OPT); \
	 } > $(COV_DIR)/unit/$(1).build.log 2>&1 \
	  || { echo "FAIL $(1): Verilator build (log $(COV_DIR)/unit/$(1).build.log)"; exit 1; }
endef
$(foreach t,$(COV_BUILDS),$(eval $(call COV_BUILD_RULE,$(t))))

# A failing run is recorded and the merge goes on. The report counts it.
define COV_UNIT_RULE
$(COV_DIR)/unit/$(1).res: $(COV_DIR)/unit/$(call cov_build_of,$(1))/V$(call cov_build_of,$(1))
	@mkdir -p $(COV_DATA)
	@timeout $(COV_TIMEOUT) \
	   $(COV_DIR)/unit/$(call cov_build_of,$(1))/V$(call cov_build_of,$(1)) \
	   $(call cov_plusargs,$(1)) $(COV_START) \
	   +verilator+coverage+file+$(COV_DATA)/$(1).dat > $(COV_DIR)/unit/$(1).log 2>&1; \
	 status=$$$$?; \
	 if [ $$$$status -eq 0 ] && grep -q "TEST PASSED" $(COV_DIR)/unit/$(1).log; \
	 then echo "PASS $(1)" | tee $$@; \
	 elif [ $$$$status -eq 124 ]; then echo "FAIL $(1) time-out (log $(COV_DIR)/unit/$(1).log)" | tee $$@; \
	 else echo "FAIL $(1) (log $(COV_DIR)/unit/$(1).log)" | tee $$@; fi
endef
$(foreach t,$(UNIT_TESTS),$(eval $(call COV_UNIT_RULE,$(t))))

cov-build: $(foreach t,$(COV_BUILDS),$(COV_DIR)/unit/$(t)/V$(t))

cov-units: $(addprefix $(COV_DIR)/unit/,$(addsuffix .res,$(UNIT_TESTS)))

# ============================================================================
# TOP LEVEL
# ============================================================================
# The top-level data are those of the runs of make test, on the same build.
# They are run again only when the build, a program or a run list is newer
# than the last of those runs, or none finished.
COV_TOP_RESULTS = $(filter-out $(RESULTS)/top_sim.res,$(TOP_RESULTS))
COV_NO_DATA     = $(filter %@random_init,$(DV_RESET_RUNS))
COV_TOP_SOURCES = $(DV_TOP_BIN) dv/top/top.mk $(wildcard dv/top/*.py dv/gen/*.py \
                    $(DV_CASES)/*.* $(DV_CASES)/*/*.S $(DV_CASES)/*/*.c $(DV_CASES)/*/*.h)

$(TOP_DONE): $(COV_TOP_SOURCES)
	@rm -rf $(DV_LOGS)
	@$(MAKE) --no-print-directory test-top

cov-top: $(TOP_DONE)

# ============================================================================
# MERGE AND REPORT
# ============================================================================
# Only the data of the runs named in the result files is merged, so runs of
# other targets left in the log folder stay out. The random-start runs of
# top_reset run in the simulator and write none.
COV_RUN_ARGS = $(addprefix --top ,$(COV_TOP_RESULTS)) $(addprefix --without-data ,$(COV_NO_DATA)) \
               --logs $(DV_LOGS)

# The cover properties are read from every source in rtl/ and dv/top, not
# from the file lists of the build, so a checker dropped from a list fails
# as absent. Each of these units must have line and branch points.
COV_RTL_UNITS = $(UNITS) common

cov-report:
	@mkdir -p $(COV_DIR)
	$(PYTHON) dv/coverage/report.py $(COV_RUN_ARGS) --list-data $(COV_DIR)/top_data.txt
	verilator_coverage --write $(COV_DIR)/merged.dat $(wildcard $(COV_DATA)/*.dat) \
	  $$(cat $(COV_DIR)/top_data.txt)
	verilator_coverage --write-info $(COV_DIR)/coverage.info $(COV_DIR)/merged.dat
	$(PYTHON) dv/coverage/report.py --data $(COV_DIR)/merged.dat \
	  --exclusions dv/coverage/exclusions.txt --known-misses dv/coverage/known_misses.txt \
	  $(if $(COV_UNITS),--units $(COV_DIR)/unit) \
	  --covers rtl --covers dv/top $(addprefix --rtl-unit ,$(COV_RTL_UNITS)) $(COV_RUN_ARGS) \
	  --out $(COV_DIR)/report.txt

# Builds first, in parallel, then the top-level runs if make test has not
# left them, then the unit runs
coverage:
	@rm -rf $(COV_DATA) $(COV_DIR)/unit/*.res
	@$(MAKE) --no-print-directory -j$(COV_JOBS) test-build $(if $(COV_UNITS),cov-build)
	@$(MAKE) --no-print-directory cov-top
	$(if $(COV_UNITS),@$(MAKE) --no-print-directory -j$(COV_JOBS) cov-units)
	@$(MAKE) --no-print-directory cov-report

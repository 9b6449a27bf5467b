COV_DIR       := $(BUILD)/coverage
COV_DATA      := $(COV_DIR)/data
COV_JOBS      ?= $(shell nproc)
COV_TIMEOUT   ?= 1800
COV_VERILATOR := verilator --binary --timing --assert --coverage-line --coverage-user \
                 -Wno-fatal -Wno-lint -Wno-style -Wno-ZERODLY --build-jobs 1

# Every variable starts at one, so the reset synchronizer starts released
# and the testbench's reset at time zero is an edge, as it is from X in the
# simulator. From zero no flop would be reset before the first clock.
COV_START      = +verilator+seed+$(SEED) +verilator+rand+reset+1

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

define COV_BUILD_RULE
$(COV_DIR)/unit/$(1)/V$(1): $(wildcard rtl/*.sv rtl/*/*.sv rtl/*/*.f dv/unit/*/*.sv dv/unit/*/*.f)
	@mkdir -p $(COV_DIR)/unit/$(1)
	$(COV_VERILATOR) --top-module $(1) -Mdir $(COV_DIR)/unit/$(1) $(call unit_rtl,$(1)) \
	  -f $(filter %/$(1).f,$(UNIT_TB_F)) > $(COV_DIR)/unit/$(1).build.log 2>&1 \
	  || { echo "FAIL $(1): Verilator build (log $(COV_DIR)/unit/$(1).build.log)"; exit 1; }
endef
$(foreach t,$(COV_BUILDS),$(eval $(call COV_BUILD_RULE,$(t))))

# A failing run is recorded and the merge goes on. The report counts it.
define COV_UNIT_RULE
$(COV_DIR)/unit/$(1).res: $(COV_DIR)/unit/$(call cov_build_of,$(1))/V$(call cov_build_of,$(1))
	@mkdir -p $(COV_DATA)
	@if timeout $(COV_TIMEOUT) \
	       $(COV_DIR)/unit/$(call cov_build_of,$(1))/V$(call cov_build_of,$(1)) \
	       $(call cov_plusargs,$(1)) $(COV_START) \
	       +verilator+coverage+file+$(COV_DATA)/$(1).dat > $(COV_DIR)/unit/$(1).log 2>&1 \
	   && grep -q "TEST PASSED" $(COV_DIR)/unit/$(1).log; \
	 then echo "PASS $(1)" | tee $$@; \
	 else echo "FAIL $(1) (log $(COV_DIR)/unit/$(1).log)" | tee $$@; fi
endef
$(foreach t,$(UNIT_TESTS),$(eval $(call COV_UNIT_RULE,$(t))))

cov-units: $(addprefix $(COV_DIR)/unit/,$(addsuffix .res,$(UNIT_TESTS)))

# ============================================================================
# TOP LEVEL
# ============================================================================
COV_TOP_BIN   := $(COV_DIR)/top/obj/Vtb_enc_core
COV_TOP_LOGS  := $(COV_DIR)/top/logs

$(COV_TOP_BIN): $(wildcard rtl/*.sv rtl/*/*.sv rtl/*.f rtl/*/*.f dv/top/*.sv dv/top/*.f)
	@mkdir -p $(COV_DIR)/top
	$(DV_PYTHON) -c "import sys; sys.path.insert(0, 'dv/top'); import run_suite; \
	  run_suite.flatten(['rtl/enc_core.f', 'rtl/enc_core_chk_all.f', 'dv/top/tb_enc_core.f'], \
	  '$(COV_DIR)/top/files.f')"
	$(COV_VERILATOR) --top-module tb_enc_core -Mdir $(COV_DIR)/top/obj \
	  -f $(COV_DIR)/top/files.f > $(COV_DIR)/top/build.log 2>&1 \
	  || { echo "FAIL tb_enc_core: Verilator build (log $(COV_DIR)/top/build.log)"; exit 1; }

cov-build: $(COV_TOP_BIN) $(foreach t,$(COV_BUILDS),$(COV_DIR)/unit/$(t)/V$(t))

# Programs of the coverage run, each in grouped and scalar dispatch: fits
# about fifteen minutes on two cores.
COV_PROGRAMS  ?= $(DV_PROGRAMS)
COV_COHERENT  ?= $(DV_COH_RUNS)
COV_DV_RUN     = $(DV_PYTHON) dv/top/run_suite.py --prebuilt \
                 --sim "$(COV_TOP_BIN) $(COV_START) +verilator+coverage+file+{stem}.dat" \
                 --programs $(DV_PROG) --logs $(COV_TOP_LOGS) --jobs $(COV_JOBS) \
                 --seed $(DV_SIM_SEED) --timeout $(COV_TIMEOUT)

$(COV_DIR)/top.res: $(COV_TOP_BIN) $(call dv_images,$(COV_PROGRAMS)) $(DV_COH_IMAGES) \
    $(DV_MODE_IMAGES) $(call dv_images,sort memcpy)
	@rm -rf $(COV_TOP_LOGS)
	@mkdir -p $(COV_TOP_LOGS)
	@{ $(COV_DV_RUN) $(DV_PLUSARGS) $(COV_PROGRAMS); \
	   $(COV_DV_RUN) --tag .coherent $(DV_COH_ARGS) $(COV_COHERENT); \
	   $(COV_DV_RUN) --tag .reset $(DV_RESET_PLUSARGS) $(DV_RESET_MID); \
	   $(COV_DV_RUN) --tag .modes $(DV_PLUSARGS) --privileges $(call dv_list,$(DV_PRIVILEGES)) \
	     $(DV_MATRIX); \
	   $(COV_DV_RUN) --tag .vm --privileges $(call dv_list,$(DV_TRANSLATED)) $(DV_VM) $(DV_VM_GEN); \
	 } > $(COV_DIR)/top.txt 2>&1; \
	 grep -E '^(PASS|FAIL) ' $(COV_DIR)/top.txt | sed 's/^\(PASS\|FAIL\) /\1 top./' > $@; \
	 grep -E '^[0-9]+ passed' $(COV_DIR)/top.txt

cov-top: $(COV_DIR)/top.res

# ============================================================================
# MERGE AND REPORT
# ============================================================================
cov-report:
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DATA)/*.dat $(COV_TOP_LOGS)/*.dat
	verilator_coverage --write-info $(COV_DIR)/coverage.info $(COV_DIR)/merged.dat
	$(PYTHON) dv/coverage/report.py --data $(COV_DIR)/merged.dat \
	  --exclusions dv/coverage/exclusions.txt --results $(COV_DIR) --logs $(COV_TOP_LOGS) \
	  --out $(COV_DIR)/report.txt

coverage:
	@rm -rf $(COV_DATA) $(COV_DIR)/unit/*.res $(COV_DIR)/top.res
	@$(MAKE) --no-print-directory -j$(COV_JOBS) cov-build
	@$(MAKE) --no-print-directory -j$(COV_JOBS) cov-units
	@$(MAKE) --no-print-directory cov-top
	@$(MAKE) --no-print-directory cov-report

# Enceladus-CPU: lint, tests, elaboration check, synthesis and models.
include tools/flow.mk

BUILD        := build
RESULTS      := $(BUILD)/results
SEED         ?= 1
PYTHON       ?= python3
JOBS         ?= $(shell nproc)
DV_JOBS      ?= $(JOBS)
COV_JOBS     ?= $(JOBS)
UNIT_TIMEOUT ?= 1800
MACRO_MODELS := $(sort $(wildcard syn/models/*.v))
UNITS        := bpu ifu idu map isu gct fxu fpu lsu mmu dcu
CORE_F       := rtl/enc_core.f
CHK_F        := rtl/enc_core_chk_all.f

.PHONY: all lint format-check format test elab synth synth-unit model formal mutants coverage clean \
        test-units test-top test-build summary

all: lint test elab

# ============================================================================
# LINT
# ============================================================================
lint: format-check
	verilator --lint-only -Wall lint/verilator.vlt -f $(CORE_F) --top-module enc_core
	slang -q -f $(CORE_F) --top enc_core

# Every RTL and checker file must be as Verible lays it out with the flags
# in lint/verible_format.flags. make format rewrites them in place.
FORMAT_FLAGS := lint/verible_format.flags
FORMAT_FILES := $(sort $(shell find rtl -name '*.sv'))

format-check:
	@mkdir -p $(BUILD)/format
	@test -n "$(FORMAT_FILES)" || { echo "format check: no RTL file found"; exit 1; }
	@bad=0; \
	 for f in $(FORMAT_FILES); do \
	   if ! verible-verilog-format --flagfile=$(FORMAT_FLAGS) --failsafe_success=false $$f \
	        > $(BUILD)/format/out.sv 2> $(BUILD)/format/err.txt; then \
	     echo "  $$f (not formatted: $$(head -1 $(BUILD)/format/err.txt))"; bad=$$((bad+1)); \
	   elif ! cmp -s $(BUILD)/format/out.sv $$f; then \
	     echo "  $$f"; bad=$$((bad+1)); \
	   fi; \
	 done; \
	 if [ $$bad -ne 0 ]; then echo "$$bad files fail the layout check (make format lays them out)"; exit 1; fi

format:
	verible-verilog-format --flagfile=$(FORMAT_FLAGS) --failsafe_success=false --inplace $(FORMAT_FILES)

# ============================================================================
# UNIT TESTS
# ============================================================================
# Each dv/unit/<unit>/tb_<name>.f is one test with top module tb_<name>. It
# is built with the RTL of the units in DEPS_tb_<name> (default: its own).
UNIT_TB_F   := $(sort $(wildcard dv/unit/*/tb_*.f))
UNIT_TESTS  := $(basename $(notdir $(UNIT_TB_F)))
DEPS_tb_lsu_dcu := lsu mmu dcu
DEPS_tb_mmu_lsu := lsu mmu dcu
DEPS_tb_mmu_lsu_err := lsu mmu
DEPS_tb_mmu_lsu_ctx := lsu
DEPS_tb_gct     := gct
DEPS_tb_gct_hyp := gct

unit_dir  = $(patsubst dv/unit/%/,%,$(dir $(filter %/$(1).f,$(UNIT_TB_F))))
unit_deps = $(if $(DEPS_$(1)),$(DEPS_$(1)),$(call unit_dir,$(1)))
unit_rtl  = -f rtl/common/enc_common.f \
            $(foreach u,$(call unit_deps,$(1)),-f rtl/$(u)/enc_$(u).f \
              $(if $(wildcard rtl/$(u)/enc_$(u)_chk.f),-f rtl/$(u)/enc_$(u)_chk.f))

define UNIT_RULE
$(RESULTS)/$(1).res: FORCE
	@mkdir -p $(BUILD)/unit $(RESULTS)
	@timeout $(UNIT_TIMEOUT) $(SIM_RUN) $(call unit_rtl,$(1)) -f $(filter %/$(1).f,$(UNIT_TB_F)) \
	   $(SIM_TOP_OPT) $(1) $(SIM_SEED_OPT) $(SEED) > $(BUILD)/unit/$(1).log 2>&1; status=$$$$?; \
	 if [ $$$$status -eq 0 ] && grep -q "TEST PASSED" $(BUILD)/unit/$(1).log; \
	 then echo "PASS $(1)" | tee $$@; \
	 elif [ $$$$status -eq 124 ]; then echo "FAIL $(1) time-out (log $(BUILD)/unit/$(1).log)" | tee $$@; \
	 else echo "FAIL $(1) (log $(BUILD)/unit/$(1).log)" | tee $$@; fi
endef
$(foreach t,$(UNIT_TESTS),$(eval $(call UNIT_RULE,$(t))))

test-units: $(addprefix $(RESULTS)/,$(addsuffix .res,$(UNIT_TESTS)))

# ============================================================================
# TOP-LEVEL TESTS
# ============================================================================
# dv/top/top.mk adds its result files to TOP_RESULTS, in the same
# PASS/FAIL form as the unit tests. Each file is one group of runs on the
# Verilator build, and the groups run one after another with DV_JOBS runs
# at a time. The stamp tells make coverage that the data of these runs
# comes from the current build.
TOP_RESULTS :=
-include dv/top/top.mk
TOP_DONE    := $(DV_LOGS)/runs.done

$(TOP_RESULTS): $(DV_TOP_BIN)

test-top: $(TOP_RESULTS)
	@touch $(TOP_DONE)

test-build: dv-programs $(DV_TOP_BIN)

# ============================================================================
# TEST SUMMARY
# ============================================================================
# The unit tests run beside the programs and the Verilator build, under
# one pool of DV_JOBS slots, and the top-level groups follow. A failed
# build stops the target after the unit tests have run. Known failures are
# run and counted; only failures not listed there fail the target.
test:
	@rm -rf $(RESULTS) $(DV_LOGS)
	@$(MAKE) --no-print-directory -k -j$(DV_JOBS) test-units test-build
	@$(MAKE) --no-print-directory test-top
	@$(MAKE) --no-print-directory summary

summary:
	@pass=$$(cat $(RESULTS)/*.res 2>/dev/null | grep -c '^PASS'); \
	 fail=$$(cat $(RESULTS)/*.res 2>/dev/null | grep -c '^FAIL'); \
	 new=0; \
	 for t in $$(cat $(RESULTS)/*.res 2>/dev/null | awk '/^FAIL/ {print $$2}'); do \
	   if ! grep -qx "$$t" dv/known_failures.txt; then echo "unexpected failure: $$t"; new=$$((new+1)); \
	   else echo "known failure: $$t"; fi; \
	 done; \
	 if [ $$((pass+fail)) -eq 0 ]; then echo "no test ran"; exit 1; fi; \
	 echo "$$pass passed, $$fail failed"; \
	 test $$new -eq 0

# ============================================================================
# ELABORATION CHECK
# ============================================================================
elab:
	$(ELAB_RUN) --top enc_core -f $(CORE_F)

# ============================================================================
# SYNTHESIS AND MODELS
# ============================================================================
synth:
	@mkdir -p $(BUILD)/synth
	$(SYNTH_RUN) $(CORE_F) $(BUILD)/synth
	$(AREA_SHARE) $(BUILD)/synth/area.rpt | tee $(BUILD)/synth/area_share.txt
	$(UNIT_SLACK) $(BUILD)/synth/endpoints.rpt | tee $(BUILD)/synth/unit_slack.txt

# One unit alone with its port budgets of syn/units, for
# example make synth-unit UNIT=mmu
UNIT ?= mmu
synth-unit:
	@mkdir -p $(BUILD)/synth_$(UNIT)
	@printf -- '-f rtl/common/enc_common.f\n-f rtl/$(UNIT)/enc_$(UNIT).f\n' > $(BUILD)/synth_$(UNIT)/files.f
	$(SYNTH_UNIT_RUN) enc_$(UNIT) $(BUILD)/synth_$(UNIT)/files.f syn/units/$(UNIT).sdc \
	  $(BUILD)/synth_$(UNIT) 2>&1 | tee $(BUILD)/synth_$(UNIT)/synth.log

-include model/model.mk
include dv/formal/formal.mk

# Gate-level runs of the synthesized netlist: a program checked against the
# reference, and the control outputs known from reset (make gate, gate-sim,
# gate-reset). They are not run in CI.
include dv/gate/gate.mk

# ============================================================================
# MUTANTS
# ============================================================================
include dv/mutants/mutants.mk

# ============================================================================
# COVERAGE
# ============================================================================
# Line and branch coverage of rtl/ from the unit tests and a top-level set,
# built by Verilator, in build/coverage/report.txt
include dv/coverage/coverage.mk

clean:
	rm -rf $(BUILD)

FORCE:

# ============================================================================
# PLACE AND ROUTE
# ============================================================================
# One unit from synthesis to a routed layout at the WC and BC corners, with
# its report and the equivalence of the routed netlist to the RTL, for
# example make pnr UNIT=map. It is not run in CI.
PNR_DIR   = $(abspath $(BUILD)/pnr/$(UNIT))
PNR_STAGE = $(PNR_DIR)/%s/asap7/$(UNIT)/base
PNR_VARS  = DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk UNIT=$(UNIT) REPO_DIR=$(CURDIR) \
            WORK_HOME=$(PNR_DIR)

.PHONY: pnr
pnr:
	@rm -rf $(PNR_DIR)
	@mkdir -p $(PNR_DIR)/synth $(foreach d,results reports logs objects,$(subst %s,$(d),$(PNR_STAGE)))
	@date +%s > $(PNR_DIR)/start
	$(PNR_FLOW) $(PNR_VARS) $(PNR_SYNTH) \
	  RUN_YOSYS_ARGS="$(PNR_SYNTH_ARGS) $(PNR_DIR)/synth/enc_$(UNIT).v" > $(PNR_DIR)/synth/synth.log 2>&1
	$(PNR_FLOW) $(PNR_VARS) $(PNR_SYNTH) \
	  RUN_YOSYS_ARGS="$(PNR_REF_ARGS) $(PNR_DIR)/synth/reference.v" > $(PNR_DIR)/synth/reference.log 2>&1
	$(PNR_FLOW) $(PNR_VARS) SYNTH_NETLIST_FILES=$(PNR_DIR)/synth/enc_$(UNIT).v > $(PNR_DIR)/flow.log 2>&1
	$(PNR_FLOW) $(PNR_VARS) run RUN_SCRIPT=$(CURDIR)/syn/pnr/final_checks.tcl \
	  RUN_LOG_NAME_STEM=7_checks > $(PNR_DIR)/checks.log 2>&1
	-$(PNR_EQUIV) $(PNR_DIR) enc_$(UNIT)
	$(PNR_REPORT) $(PNR_DIR) $(UNIT) > $(PNR_DIR)/summary.txt; status=$$?; cat $(PNR_DIR)/summary.txt; exit $$status

# Gate-level runs of the netlist of make synth, outside CI.
# GATE_SIM_RUN and GATE_LIB_OPT come from the tool include.

GATE_DIR        := $(BUILD)/gate
GATE_NETLIST    ?= $(BUILD)/synth/enc_core.v
GATE_PROGRAM    ?= memcpy
GATE_SEED       ?= 1
GATE_CHECK      ?= 3000
GATE_MAX_CYCLES ?= 50000
GATE_CELL_DIR   = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS      = $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v
GATE_DESIGN     = rtl/enc_pkg.sv $(GATE_NETLIST) $(MACRO_MODELS) \
                  $(addprefix $(GATE_LIB_OPT) ,$(GATE_CELLS))
GATE_TB         = dv/top/enc_tb_pkg.sv dv/top/enc_tb_l2.sv dv/gate/enc_gate_known.sv

# The reset run has the L2 model's coherent agent snoop from the first
# cycle after reset on
GATE_RESET_ARGS = +ELF=$(DV_PROG)/$(GATE_PROGRAM).elf +RESET_CHECK=$(GATE_CHECK) \
                  +L2_COHERENT +L2_SNOOP_AFTER_RESET
GATE_SIM_ARGS   = +ELF=$(DV_PROG)/$(GATE_PROGRAM).elf +STORES=$(GATE_DIR)/$(GATE_PROGRAM).stores \
                  +MAX_CYCLES=$(GATE_MAX_CYCLES)

# A netlist older than the RTL or the synthesis scripts is made again
GATE_SOURCES    := $(shell find rtl -name '*.sv') $(wildcard rtl/*.f rtl/*/*.f) \
                   tools/synth.tcl tools/synth_common.tcl syn/constraints.sdc

.PHONY: gate gate-sim gate-reset gate-inputs

# Both runs, the second also when the first fails
gate:
	@status=0; \
	 $(MAKE) --no-print-directory gate-reset || status=1; \
	 $(MAKE) --no-print-directory gate-sim || status=1; \
	 exit $$status

$(GATE_NETLIST): $(GATE_SOURCES)
	$(MAKE) --no-print-directory synth

$(GATE_DIR)/%.stores: $(DV_PROG)/%.elf dv/gate/spike_stores.py dv/top/spike_trace.py
	@mkdir -p $(GATE_DIR)
	$(DV_PYTHON) dv/gate/spike_stores.py $< $@

# The cell models are the kit's own, so a missing file stops the run
gate-inputs: $(GATE_NETLIST)
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	@for group in AO INVBUF OA SEQ SIMPLE; do \
	   ls $(GATE_CELL_DIR)/*_$${group}_RVT_*.v > /dev/null 2>&1 \
	     || { echo "gate: no $$group cell models in $(GATE_CELL_DIR)"; exit 1; }; \
	 done
	@test -f $(GATE_CELL_DIR)/empty.v || { echo "gate: no $(GATE_CELL_DIR)/empty.v"; exit 1; }

# Each run prints PASS or FAIL with its time and leaves its log and a result
# file in GATE_DIR. Both runs use one testbench, the reset check with
# +RESET_CHECK.
define GATE_RUN
	@mkdir -p $(GATE_DIR)
	@start=$$(date +%s); \
	 $(GATE_SIM_RUN) $(GATE_DESIGN) $(GATE_TB) dv/gate/tb_enc_gate.sv --top tb_enc_gate \
	   --seed $(GATE_SEED) $(2) > $(GATE_DIR)/$(1).log 2>&1; status=$$?; \
	 seconds=$$(( $$(date +%s) - start )); \
	 if [ $$status -eq 0 ] && grep -q "^TEST PASSED" $(GATE_DIR)/$(1).log; then \
	   echo "PASS $(1) $(GATE_PROGRAM) in $$seconds s" | tee $(GATE_DIR)/$(1).res; \
	 else \
	   echo "FAIL $(1) $(GATE_PROGRAM) in $$seconds s (log $(GATE_DIR)/$(1).log)" \
	     | tee $(GATE_DIR)/$(1).res; \
	 fi; \
	 grep "^RESULT\|^X CHECK\|^MISMATCH\|^TB:" $(GATE_DIR)/$(1).log; \
	 grep -q "^PASS" $(GATE_DIR)/$(1).res
endef

gate-reset: gate-inputs $(DV_PROG)/$(GATE_PROGRAM).elf
	$(call GATE_RUN,gate_reset,$(GATE_RESET_ARGS))

gate-sim: gate-inputs $(DV_PROG)/$(GATE_PROGRAM).elf $(GATE_DIR)/$(GATE_PROGRAM).stores
	$(call GATE_RUN,gate_sim,$(GATE_SIM_ARGS))

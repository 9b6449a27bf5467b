# Commands of the simulator, synthesis, layout and equivalence tools.
# The project Makefile and the dv make fragments reach the tools only
# through these variables.

# SIMULATION
SIM_RUN      = poppy sim --threads 1 --error-exit 1
SIM_LINT     = poppy sim --lint-only
SIM_SEED_OPT = --seed
SIM_TOP_OPT  = --top
SIM_RANDINIT = -initreg random:$(SEED)

# GATE-LEVEL SIMULATION
# The netlist runs in four states from X, with the kit's cell models read as
# a library and their specify blocks off. Files without a time unit take
# the cell models' nanosecond.
GATE_SIM_RUN = poppy sim --threads 1 --error-exit 1 -nospecify --timescale 1ns/1ps
GATE_LIB_OPT = -v

# ELABORATION CHECK
# Refuses latches, combinational loops, undriven and multiply driven nets.
ELAB_RUN     = gatesyn lint --rules chip --no-latches -D SYNTHESIS \
               $(addprefix --ours ,$(MACRO_MODELS))

# SYNTHESIS
SYNTH_RUN    = gatesyn tools/synth.tcl
SYNTH_UNIT_RUN = gatesyn tools/synth_unit.tcl
AREA_SHARE   = python3 tools/area_share.py
UNIT_SLACK   = python3 tools/slack_per_unit.py

# EQUIVALENCE
EQ_RUN       = eqcheck --config

# PLACE AND ROUTE
# The stock OpenROAD flow scripts, with gatesyn for synthesis and laypnr in
# place of openroad. gatesyn reads the flow's own variables (--orfs) and its
# netlist goes into the flow as SYNTH_NETLIST_FILES. gatesyn reads the port
# delays' -reference_pin as the clock at that pin (SDC-002), which is the
# same before a clock tree exists.
PNR_FLOW       = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                 OPENROAD_EXE=$(shell command -v laypnr)
PNR_SYNTH      = YOSYS_EXE=$(shell command -v gatesyn) \
                 SYNTH_GATESYN_STAGES=$(PNR_DIR)/synth/stages run-yosys
PNR_SYNTH_ARGS = --orfs -o
PNR_REF_ARGS   = --orfs -ref
PNR_EQUIV      = python3 tools/pnr/equiv.py
PNR_REPORT     = python3 tools/pnr/report.py

# Commands of the simulator, synthesis, layout and equivalence tools.
# The project Makefile and the dv make fragments reach the tools only
# through these variables.

# SIMULATION
SIM_RUN      = poppy sim --threads 1 --error-exit 1
SIM_LINT     = poppy sim --lint-only
SIM_SEED_OPT = --seed
SIM_TOP_OPT  = --top
SIM_RANDINIT = -initreg random:$(SEED)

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

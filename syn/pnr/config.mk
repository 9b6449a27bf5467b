# Layout of one unit in ASAP7, shared by all units. The make target passes
# UNIT (for example map) and REPO_DIR, the top of the repository.

# DESIGN
export PLATFORM        = asap7
export DESIGN_NAME     = enc_$(UNIT)
export DESIGN_NICKNAME = $(UNIT)

unit_file_lists = $(REPO_DIR)/rtl/common/enc_common.f $(REPO_DIR)/rtl/$(UNIT)/enc_$(UNIT).f
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(shell cat $(unit_file_lists) | grep -v '^\s*\(//\|\#\|$$\)'))
export SDC_FILE      = $(REPO_DIR)/syn/units/$(UNIT).sdc

# CORNERS
# Every stage times both corners. The macros come with one library, which
# serves at both.
macro_names = fakeram7_2048x39 fakeram_512x8 fakeram_256x128 fakeram_256x64 \
              fakeram7_128x64 fakeram7_64x256 fakeregfile_128x64 \
              fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach m,$(macro_names),$(PLATFORM_DIR)/lef/$(m).lef)
export GDS_ALLOW_EMPTY = fakeram.*|fakeregfile.*
macro_libs = $(foreach m,$(macro_names),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(macro_libs)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(macro_libs)

# FLOORPLAN AND PLACEMENT
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export MACRO_PLACE_HALO   = 4 4
export CORE_UTILIZATION  ?= 40
export PLACE_DENSITY     ?= 0.60

# TIMING REPAIR
# Hold is repaired to 20 ps over the constraint, because the parasitics of
# the detailed route move hold paths by up to 10 ps after the last repair.
export HOLD_SLACK_MARGIN = 20

# RUN
export NUM_CORES ?= 2
export OR_SEED   ?= 1

# Die size and other settings that differ by unit
-include $(REPO_DIR)/syn/pnr/$(UNIT).mk

# Layout of one unit, chosen by UNIT (the module cqf_$(UNIT))
UNIT     ?= time
CQF_ROOT := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))..)

# DESIGN
export PLATFORM        = asap7
export DESIGN_NAME     = cqf_$(UNIT)
export DESIGN_NICKNAME = $(UNIT)

export VERILOG_FILES        = $(addprefix $(CQF_ROOT)/,$(filter-out +incdir+%,$(shell cat $(CQF_ROOT)/rtl/cqf_top.f)))
export VERILOG_INCLUDE_DIRS = $(CQF_ROOT)/rtl/include
export VERILOG_DEFINES      = -DCQF_MACROS
export SDC_FILE             = $(CQF_ROOT)/pnr/cqf_unit.sdc

# REDUCED SIZES
# The buffer is laid out with a sixth of its blocks. Its per-context tables
# and the block and descriptor links keep their own macros at any size.
PARAMS_buf = BLOCKS 1024
export VERILOG_TOP_PARAMS = $(PARAMS_$(UNIT))

# MACROS
CQF_MACRO_CELLS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 \
                  fakeregfile_128x64 fakeregfile_64x64

# The register files' M4 obstruction starts 0.1 um in from their pin edge and
# leaves the ends of their M4 rails open beside the pins, where the router
# left spacing faults and shorts. The flow reads copies whose M4 obstruction
# covers the whole macro, as the RAMs' obstructions do.
CQF_REGFILES = fakeregfile_128x64 fakeregfile_64x64
CQF_LEF_DIR  = $(WORK_HOME)/lef
$(foreach macro,$(CQF_REGFILES),$(if $(wildcard $(CQF_LEF_DIR)/$(macro).lef),, \
  $(shell mkdir -p $(CQF_LEF_DIR) && python3 $(CQF_ROOT)/pnr/cover_obs.py \
    $(FLOW_HOME)/platforms/$(PLATFORM)/lef/$(macro).lef $(CQF_LEF_DIR)/$(macro).lef)))

export ADDITIONAL_LEFS  = $(foreach macro,$(filter-out $(CQF_REGFILES),$(CQF_MACRO_CELLS)),$(PLATFORM_DIR)/lef/$(macro).lef) \
                          $(foreach macro,$(CQF_REGFILES),$(CQF_LEF_DIR)/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(CQF_MACRO_CELLS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
UTILIZATION_default = 45
export CORE_UTILIZATION = $(or $(UTILIZATION_$(UNIT)),$(UTILIZATION_default))
export PLACE_DENSITY    = 0.60

# TIMING REPAIR
# rel's repair after global routing left its worst setup path (time_now into
# u_dec.step_armed_q) 6.7 ps above zero, and detailed routing took 37 ps of
# that back. Its repairs aim for 50 ps in hand instead.
SETUP_MARGIN_rel = 50
export SETUP_SLACK_MARGIN = $(SETUP_MARGIN_$(UNIT))

# ulp_bld's hold repair left the path from u_plan.pl_stream_q into its ring
# register file 1.2 ps short at the fast corner. Its hold repairs aim for
# 20 ps in hand instead.
HOLD_MARGIN_ulp_bld = 20
export HOLD_SLACK_MARGIN = $(HOLD_MARGIN_$(UNIT))

# REPORTS
export POST_FINAL_REPORT_TCL = $(CQF_ROOT)/pnr/final_checks.tcl

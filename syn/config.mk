CQF_ROOT := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))..)
CQF_SYNTH_DIR ?= $(CQF_ROOT)/build/synth

# DESIGN
export PLATFORM        = asap7
export DESIGN_NAME     = cqf_top
export DESIGN_NICKNAME = cqf_top

export VERILOG_FILES   = $(addprefix $(CQF_ROOT)/,$(filter-out +incdir+%,$(shell cat $(CQF_ROOT)/rtl/cqf_top.f)))
export VERILOG_INCLUDE_DIRS = $(CQF_ROOT)/rtl/include
export VERILOG_DEFINES = -DCQF_MACROS
export SDC_FILE        = $(CQF_ROOT)/syn/cqf_top.sdc

# The netlist of the synthesis step is taken as it stands.
export SYNTH_NETLIST_FILES = $(CQF_SYNTH_DIR)/cqf_top.v

# MACROS
CQF_MACRO_CELLS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 \
                  fakeregfile_128x64 fakeregfile_64x64

export ADDITIONAL_LEFS = $(foreach macro,$(CQF_MACRO_CELLS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(CQF_MACRO_CELLS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# The macros take about 217,000 um2 and the standard cells about 34,000 um2,
# so the die is sized for the macro columns with room for their halos.
export DIE_AREA       = 0 0 800 800
export CORE_AREA      = 5 5 795 795
export PLACE_DENSITY  = 0.55

# Synthesis of the whole design at the ASAP7 slow corner

SYNTH_OUT      ?= build/synth
SYNTH_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR   = $(SYNTH_PLATFORM)/lib/NLDM

# standard cells first, macros last
SYNTH_STD_LIBS  = asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACROS    = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 \
                  fakeregfile_128x64 fakeregfile_64x64
SYNTH_LIBS      = $(addprefix $(SYNTH_LIB_DIR)/,$(SYNTH_STD_LIBS) $(addsuffix .lib,$(SYNTH_MACROS)))

# A constraint that names nothing, or a port without a delay, fails the run.
define SYNTH
mkdir -p $(SYNTH_OUT)
$(SIM) -f syn/models/ram_map.f $(SIM_TOP_OPT) cqf_ram_map_tb $(SIM_SEED_OPT) 1
SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_THREADS=$(JOBS) gatesyn tools/synth.tcl $(TOP) $(RTL_LIST) syn/cqf_top.sdc $(SYNTH_OUT) > $(SYNTH_OUT)/synth.log 2>&1 || (tail -20 $(SYNTH_OUT)/synth.log; exit 1)
! grep 'SDC-00[26]' $(SYNTH_OUT)/synth.log
python3 syn/check_reports.py $(SYNTH_OUT)
endef

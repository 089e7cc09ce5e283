# Coquette-FHI build and checks. Tool commands are in tools/tools.mk, tools/synth.mk and tools/pnr.mk.

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk

TOP      := cqf_top
RTL_LIST := rtl/cqf_top.f
BUILD    := build
JOBS     ?= $(shell nproc)

export SIM_CMD := $(SIM)
export SIM_TOP_OPT
export SIM_SEED_OPT
export SIM_FLAGS := $(call SIM_RANDINIT,1,$(TOP))
export JOBS

.PHONY: ci lint elab test test-unit test-model test-top formal mutants coverage coverage-lines cover-points \
        synth pnr gates clean

# The long checks run three at a time, each on half the cores, because the
# equivalence proofs of the mutants run on one core each. Line coverage takes
# the place of the proofs when they end. The cover points are read once the
# top-level runs are done.
CI_JOBS = $(shell echo $$(( ($(JOBS) + 1) / 2 )))

ci: lint elab
	$(MAKE) -j3 --output-sync=target JOBS=$(CI_JOBS) test formal mutants coverage-lines
	$(MAKE) cover-points

lint:
	verilator --lint-only -Wall -f $(RTL_LIST) --top-module $(TOP)
	slang -q --error-limit=20 -Werror -f $(RTL_LIST) --top $(TOP)

elab:
	mkdir -p $(BUILD)
	$(ELAB) $(ELAB_TOP_OPT) $(TOP) -f $(RTL_LIST) > $(BUILD)/elab.log 2>&1 || (cat $(BUILD)/elab.log; exit 1)
	$(ELAB_CHECK) $(BUILD)/elab.log

test: test-unit test-top

test-unit: test-model
	UNIT_FLAGS="$(call SIM_RANDINIT,1,cqf_buf)" dv/scripts/run_unit.sh buf
	UNIT_FILES=files_ul.f BUILD_DIR=$(BUILD)/unit_ul UNIT_FLAGS="$(call SIM_RANDINIT,1,cqf_buf)" dv/scripts/run_unit.sh buf
	UNIT_FLAGS="$(call SIM_RANDINIT,1,cqf_rel)" dv/scripts/run_unit.sh rel
	dv/scripts/run_unit.sh comp
	BUILD_DIR=$(BUILD)/unit-randinit UNIT_FLAGS="$(call SIM_RANDINIT,2,cqf_ulp_comp)" dv/scripts/run_unit.sh comp 2

# self-tests of the compression, downlink and uplink packet models, and the register header against the specification
test-model:
	mkdir -p $(BUILD)/model
	$(CC) -std=c11 -O2 -Wall -Wextra -Werror -Idv/model -Idv/odu dv/model/cqf_model.c dv/model/cqf_model_ul.c \
	  dv/model/cqf_model_dm.c dv/model/cqf_bfp.c dv/odu/cqf_odu.c dv/model/cqf_model_check.c \
	  -o $(BUILD)/model/cqf_model_check
	$(BUILD)/model/cqf_model_check
	$(CC) -std=c11 -O2 -Wall -Wextra -Werror -Idv/model dv/model/cqf_bfp.c dv/model/cqf_bfp_check.c \
	  -o $(BUILD)/model/cqf_bfp_check
	$(BUILD)/model/cqf_bfp_check
	$(CC) -std=c11 -O2 -Wall -Wextra -Werror -Idv/model -Idv/odu dv/model/cqf_model.c dv/model/cqf_model_ul.c \
	  dv/model/cqf_model_dm.c dv/model/cqf_bfp.c dv/odu/cqf_odu.c dv/model/cqf_model_ul_check.c \
	  -o $(BUILD)/model/cqf_model_ul_check
	$(BUILD)/model/cqf_model_ul_check $(BUILD)/model/cqf_model_ul_check.pcap
	python3 dv/scripts/check_pcap.py $(BUILD)/model/cqf_model_ul_check.pcap
	$(CC) -std=c11 -O2 -Wall -Wextra -Werror -Idv/model -Idv/odu dv/model/cqf_model.c dv/model/cqf_model_ul.c \
	  dv/model/cqf_model_dm.c dv/model/cqf_bfp.c dv/odu/cqf_odu.c dv/model/cqf_model_dm_check.c \
	  -o $(BUILD)/model/cqf_model_dm_check
	$(BUILD)/model/cqf_model_dm_check $(BUILD)/model/cqf_model_dm_check.pcap
	python3 dv/scripts/check_pcap.py $(BUILD)/model/cqf_model_dm_check.pcap
	$(CC) -std=c11 -O2 -Wall -Wextra -Werror -Isw dv/model/cqf_regs_check.c -o $(BUILD)/model/cqf_regs_check
	$(BUILD)/model/cqf_regs_check

test-top:
	dv/scripts/run_all.sh dv/tests/tests.list

formal:
	formal/run.sh formal/proofs.list

mutants:
	dv/mutants/run.sh

# line and branch coverage of the unit benches and the runs of coverage.list, kept in
# build/coverage, then the cover points of every run that test-top left in build/dv
coverage: coverage-lines cover-points

coverage-lines:
	BUILD_DIR=$(BUILD)/coverage dv/scripts/coverage.sh dv/tests/coverage.list

cover-points:
	dv/scripts/cover_points.sh dv/tests/tests.list $(BUILD)/dv

synth:
	$(SYNTH)

$(SYNTH_OUT)/$(TOP).v: $(filter-out +incdir+%,$(shell cat $(RTL_LIST))) $(wildcard rtl/include/*.vh) syn/cqf_top.sdc
	$(SYNTH)

# layout of every unit, outside CI; make -k -j2 pnr runs two at a time
pnr: $(addprefix pnr-,$(PNR_UNITS))

pnr-%:
	mkdir -p $(PNR_OUT)
	$(call PNR_UNIT,$*)

# the netlist of make synth in the simulator
gates: $(SYNTH_OUT)/$(TOP).v
	$(GATES)

clean:
	rm -rf $(BUILD)

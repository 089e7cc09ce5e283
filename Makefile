# Coquette-FHI build and checks. Tool commands are in tools/tools.mk and tools/synth.mk.

include tools/tools.mk
include tools/synth.mk

TOP      := cqf_top
RTL_LIST := rtl/cqf_top.f
BUILD    := build
JOBS     ?= $(shell nproc)

export SIM_CMD := $(SIM)
export SIM_TOP_OPT
export SIM_SEED_OPT
export SIM_FLAGS := $(call SIM_RANDINIT,1,$(TOP))
export JOBS

.PHONY: ci lint elab test test-unit test-top formal mutants coverage synth clean

ci: lint elab test formal mutants

lint:
	verilator --lint-only -Wall -f $(RTL_LIST) --top-module $(TOP)
	slang -q --error-limit=20 -Werror -f $(RTL_LIST) --top $(TOP)

elab:
	mkdir -p $(BUILD)
	$(ELAB) $(ELAB_TOP_OPT) $(TOP) -f $(RTL_LIST) > $(BUILD)/elab.log 2>&1 || (cat $(BUILD)/elab.log; exit 1)
	$(ELAB_CHECK) $(BUILD)/elab.log

test: test-unit test-top

test-unit:
	dv/scripts/run_unit.sh buf
	UNIT_FILES=files_ul.f BUILD_DIR=$(BUILD)/unit_ul dv/scripts/run_unit.sh buf
	dv/scripts/run_unit.sh rel

test-top:
	dv/scripts/run_all.sh dv/tests/tests.list

formal:
	formal/run.sh formal/proofs.list

mutants:
	dv/mutants/run.sh

# line and branch coverage of the top-level tests, kept in build/coverage
coverage:
	BUILD_DIR=$(BUILD)/coverage dv/scripts/coverage.sh dv/tests/tests.list

synth:
	$(SYNTH)

clean:
	rm -rf $(BUILD)

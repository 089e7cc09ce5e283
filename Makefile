# Coquette-FHI build and checks. Tool commands are in tools/tools.mk.

include tools/tools.mk

TOP      := cqf_top
RTL_LIST := rtl/cqf_top.f
BUILD    := build
JOBS     ?= $(shell nproc)

.PHONY: ci lint elab test test-unit test-top mutants clean

ci: lint elab test mutants

lint:
	verilator --lint-only -Wall -f $(RTL_LIST) --top-module $(TOP)
	slang -q --error-limit=20 -Werror -f $(RTL_LIST) --top $(TOP)

elab:
	$(ELAB) $(ELAB_TOP_OPT) $(TOP) -f $(RTL_LIST)

test: test-unit test-top

export SIM_CMD := $(SIM)
export SIM_TOP_OPT
export SIM_SEED_OPT
export SIM_FLAGS := $(call SIM_RANDINIT,1,$(TOP))

test-unit:
	dv/scripts/run_unit.sh buf
	dv/scripts/run_unit.sh rel

test-top:
	dv/scripts/run_all.sh dv/tests/tests.list

mutants:
	dv/mutants/run.sh

clean:
	rm -rf $(BUILD)

.PHONY: formal
formal:
	formal/run.sh formal/proofs.list

include tools/synth.mk

.PHONY: synth
synth:
	$(SYNTH)

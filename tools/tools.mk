# Commands of the team's tools, one variable per step

# simulation: compile and run in one call, exit 1 on $error or a failed assertion
SIM          ?= poppy sim
SIM_SEED_OPT  = --seed
SIM_TOP_OPT   = --top
# random initial state of the design under test
SIM_RANDINIT  = --two-state=random:$(1) --two-state-module $(2)

# elaboration checks: no latch, loop, undriven or multiply driven net
ELAB         ?= gatesyn lint --rules chip --no-latches
ELAB_TOP_OPT  = --top
# fails on any warning not waived with its reason in tools/elab_waivers.tsv
ELAB_CHECK    = python3 tools/elab_check.py tools/elab_waivers.tsv

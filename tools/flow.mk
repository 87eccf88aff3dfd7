# Commands of the team's simulator, synthesis, router and equivalence tools.
# The Makefile includes this file and uses only the variables below.

SIM_TOOL    ?= poppy
SYNTH_TOOL  ?= gatesyn
PNR_TOOL    ?= laypnr
EQUIV_TOOL  ?= eqcheck

# ONE TEST: {list} {top} {seed} {args} {cache} are filled in by the test runner
# Tests of one file list and top load one compile from the cache, which the
# simulator checks against the sources on every run. A run with a two-state
# part is never kept there and compiles each time.
SIM_TEMPLATE ?= $(SIM_TOOL) sim -f {list} --top {top} --seed {seed} --cache {cache} {args}

# RANDOM INITIAL STATE OF EVERY REGISTER AND MEMORY WORD
SIM_RANDOM_INIT ?= --two-state=random:{seed} --two-state-module bslc_top

# GATE-LEVEL RUN: four states from X, cell timing off
GLS_SIM_CMD ?= $(SIM_TOOL) sim -nospecify --timescale 1ns/1ps

# WHOLE-DESIGN READ: no latch, loop, undriven or multiply driven net
ELAB_CMD ?= $(SYNTH_TOOL) lint --rules chip --no-latches --portable \
  $(foreach m,$(MACRO_MODELS),--ours $(m))

TOOL_CHECK_LIST = $(SIM_TOOL) $(SYNTH_TOOL)

.PHONY: tools-check
tools-check:
	@for t in $(TOOL_CHECK_LIST); do \
	  command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; \
	done

# SYNTHESIS OF ONE TOP: top, output folder and parameters follow
SYNTH_CMD ?= $(SYNTH_TOOL) tools/synth.tcl

# LAYOUT: the stock flow runs the router in place of openroad
PNR_EXE ?= $(shell command -v $(PNR_TOOL))

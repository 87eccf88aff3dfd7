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
# One thread a test, because the runner already runs TEST_JOBS tests at once
# and more threads only add CPU time on a machine with few cores.
SIM_THREADS  ?= 1
SIM_TEMPLATE ?= $(SIM_TOOL) sim -f {list} --top {top} --seed {seed} --threads $(SIM_THREADS) \
  --cache {cache} {args}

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

# SIMULATOR MESSAGES: a build error, and a failed check or assertion at run time
SIM_BUILD_ERROR ?= ^([^ :]+:[0-9]+: error: |poppy: error: )
SIM_RUN_ERROR   ?= ^(ERROR|FATAL):

# EQUIVALENCE: a job template takes {golden} {boxes} {netlist} {top}
# {libraries} {hints} {threads} {budget} {report} {log}, and the run exits 0
# only on a proof. The first proves a netlist against the reference that
# synthesis writes from the RTL, the second one netlist against another.
EQUIV_JOB_TEMPLATE ?= tools/equiv_job.yaml
EQUIV_NETLIST_JOB_TEMPLATE ?= tools/equiv_netlist_job.yaml
EQUIV_CMD ?= $(EQUIV_TOOL) --config

# UNIT REFERENCE: the script adds --top, -o, --lib, --blackbox and the
# elaborated design that synthesis writes with the units kept
EQUIV_REF_CMD ?= $(SYNTH_TOOL) ref

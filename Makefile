MACRO_MODELS = $(sort $(wildcard syn/macros/*.v))

include tools/flow.mk

BUILDS      ?= skewed decoupled
TOP         ?= bslc_top
BUILD_DIR   ?= build
TEST_LIST   ?= dv/tests.list
PERF_LIST   ?= dv/perf.list
REGRESS_LIST ?= dv/regress.list

VERILATOR   ?= verilator
SLANG       ?= slang
PYTHON      ?= python3

LINT_WAIVERS = rtl/lint/waivers.vlt
BUILD_PARAM_skewed    = 0
BUILD_PARAM_decoupled = 1

.PHONY: all lint lint-mismatch bind-check test elab perf regress verilator idf-vectors idf-check regmap regmap-check clean synth \
  synth-slice synth-decoupled synth-slice-decoupled pnr pnr-decoupled equiv equiv-synth equiv-route formal \
  coverage coverage-report coverage-annotate

all: lint test elab

# LINT
lint: $(addprefix lint-,$(BUILDS)) lint-mismatch bind-check

# Every checker and cover bind of dv/checkers, elaborated with each file list
# and top of the test lists that reads it
bind-check:
	SLANG=$(SLANG) BIND_CHECK_OUT=$(BUILD_DIR)/bind_check \
	  BIND_CHECK_LISTS='$(TEST_LIST) $(REGRESS_LIST) $(PERF_LIST)' scripts/check_binds.sh

# Each file list read with the other build's BUILD must stop at the build check.
MISMATCH_LOG = $(BUILD_DIR)/lint/mismatch
lint-mismatch:
	mkdir -p $(BUILD_DIR)/lint
	! $(VERILATOR) --lint-only --top-module $(TOP) -GBUILD=$(BUILD_PARAM_decoupled) \
	  -f rtl/bslc_skewed.f > $(MISMATCH_LOG)-skewed-v.log 2>&1
	! $(VERILATOR) --lint-only --top-module $(TOP) -GBUILD=$(BUILD_PARAM_skewed) \
	  -f rtl/bslc_decoupled.f > $(MISMATCH_LOG)-decoupled-v.log 2>&1
	! $(SLANG) --top $(TOP) -G BUILD=$(BUILD_PARAM_decoupled) -f rtl/bslc_skewed.f \
	  > $(MISMATCH_LOG)-skewed-s.log 2>&1
	! $(SLANG) --top $(TOP) -G BUILD=$(BUILD_PARAM_skewed) -f rtl/bslc_decoupled.f \
	  > $(MISMATCH_LOG)-decoupled-s.log 2>&1
	grep -l bslc_build_does_not_match_file_list $(MISMATCH_LOG)-*.log | wc -l | grep -qx 4

lint-%:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -GBUILD=$(BUILD_PARAM_$*) \
	  $(LINT_WAIVERS) -f rtl/bslc_$*.f
	$(SLANG) --top $(TOP) -G BUILD=$(BUILD_PARAM_$*) --error-limit 50 \
	  -Wextra -Werror -f rtl/bslc_$*.f

# TESTS
test: tools-check idf-check regmap-check
	SIM_TEMPLATE='$(SIM_TEMPLATE)' SIM_RANDOM_INIT='$(SIM_RANDOM_INIT)' TEST_OUT=$(BUILD_DIR)/test \
	  scripts/run_tests.sh $(TEST_LIST)

perf: tools-check
	SIM_TEMPLATE='$(SIM_TEMPLATE)' SIM_RANDOM_INIT='$(SIM_RANDOM_INIT)' TEST_OUT=$(BUILD_DIR)/perf \
	  scripts/run_tests.sh $(PERF_LIST)
	@grep -h '^FIGURE' $(BUILD_DIR)/perf/*.log || { echo "no figure reported"; exit 1; }

# FULL REGRESSION: the CI list, the regression list and make perf
REGRESS_DIR = $(BUILD_DIR)/regress

regress: tools-check idf-check regmap-check regs-header-check
	@mkdir -p $(REGRESS_DIR)
	@{ SIM_TEMPLATE='$(SIM_TEMPLATE)' SIM_RANDOM_INIT='$(SIM_RANDOM_INIT)' TEST_OUT=$(REGRESS_DIR)/test \
	  scripts/run_tests.sh $(TEST_LIST) $(REGRESS_LIST); echo $$? > $(REGRESS_DIR)/test.rc; } | \
	  tee $(REGRESS_DIR)/test.txt
	@{ $(MAKE) --no-print-directory perf; echo $$? > $(REGRESS_DIR)/perf.rc; } | tee $(REGRESS_DIR)/perf.txt
	@cat $(REGRESS_DIR)/test.txt $(REGRESS_DIR)/perf.txt | awk \
	  '/^[0-9]+ passed, [0-9]+ failed, [0-9]+ known failing/ { p += $$1; f += $$3; k += $$5; n++ } \
	  END { if (n != 2) { print "regress: a part printed no count"; exit 1 } \
	  printf "regress: %d passed, %d failed, %d known failing\n", p, f, k }'
	@test "$$(cat $(REGRESS_DIR)/test.rc)" = 0 && test "$$(cat $(REGRESS_DIR)/perf.rc)" = 0

# THE TOP-LEVEL TESTS OF BOTH BUILDS IN VERILATOR, OUTSIDE CI
# VERILATOR_TESTS names a subset, VERILATOR_COVERAGE=1 adds line coverage,
# VERILATOR_OPT sets the C++ optimization level, VERILATOR_FLAGS adds
# Verilator options, VERILATOR_REUSE=1 keeps built tops
VERILATOR_TESTS    ?=
VERILATOR_COVERAGE ?= 0
VERILATOR_OPT      ?= -O0
VERILATOR_FLAGS    ?= -O0
VERILATOR_REUSE    ?= 0

verilator:
	VERILATOR=$(VERILATOR) VERILATOR_COVERAGE=$(VERILATOR_COVERAGE) TEST_LIST=$(TEST_LIST) \
	  VERILATOR_OPT=$(VERILATOR_OPT) VERILATOR_FLAGS='$(VERILATOR_FLAGS)' VERILATOR_REUSE=$(VERILATOR_REUSE) \
	  dv/verilator/run.sh $(BUILD_DIR)/verilator $(VERILATOR_TESTS)

include dv/coverage/coverage.mk

# THE REGISTER HEADER AGAINST THE REGISTER MAP OF THE SPECIFICATION
REGS_HEADER ?= sw/include/bslc_regs.h

.PHONY: regs-header-check
test: regs-header-check

regs-header-check:
	$(PYTHON) scripts/regs_header_check.py --spec doc/interface.rst --header $(REGS_HEADER) \
	  --out $(BUILD_DIR)/regs_header --cc $(CC)

# ELABORATION
elab: tools-check $(addprefix elab-,$(BUILDS))

elab-%:
	mkdir -p $(BUILD_DIR)/elab
	$(ELAB_CMD) --top $(TOP) -G BUILD=$(BUILD_PARAM_$*) -f rtl/bslc_$*.f \
	  > $(BUILD_DIR)/elab/$*.log 2>&1 || { cat $(BUILD_DIR)/elab/$*.log; exit 1; }
	@tail -n 5 $(BUILD_DIR)/elab/$*.log

# PROTOCOL MODELS, OUTSIDE CI
MODEL_BUILD = $(BUILD_DIR)/model
include model/model.mk

# MUTANTS, OUTSIDE CI
include dv/mutants/mutants.mk

# GATE-LEVEL RUN OF THE REDUCED TOP, OUTSIDE CI
.PHONY: gls gls-synth
include dv/gls/gls.mk

# FORMAL PROOFS AT SMALL SIZES
include dv/formal/formal.mk

# GENERATED IDF VECTORS
idf-vectors:
	$(PYTHON) scripts/idf_vectors.py dv/tests/cases/idf_vectors.hex

# the committed vectors must match their generator
idf-check:
	mkdir -p $(BUILD_DIR)
	$(PYTHON) scripts/idf_vectors.py $(BUILD_DIR)/idf_vectors.hex
	cmp $(BUILD_DIR)/idf_vectors.hex dv/tests/cases/idf_vectors.hex

# GENERATED REGISTER MAP
REGMAP_TABLE  = scripts/regmap.csv
REGMAP_VH     = rtl/include/bslc_regmap.vh
REGMAP_HEADER = sw/include/bslc_regs.h
CC           ?= cc

regmap:
	$(PYTHON) scripts/regmap.py --table $(REGMAP_TABLE) --vh $(REGMAP_VH) --header $(REGMAP_HEADER)

# the committed include files must match their table, and the header must compile
regmap-check:
	mkdir -p $(BUILD_DIR)/regmap
	$(PYTHON) scripts/regmap.py --table $(REGMAP_TABLE) --vh $(BUILD_DIR)/regmap/bslc_regmap.vh \
	  --header $(BUILD_DIR)/regmap/bslc_regs.h
	cmp $(BUILD_DIR)/regmap/bslc_regmap.vh $(REGMAP_VH)
	cmp $(BUILD_DIR)/regmap/bslc_regs.h $(REGMAP_HEADER)
	$(CC) -std=c99 -Wall -Wextra -Werror -fsyntax-only -x c $(REGMAP_HEADER)

# SYNTHESIS AND LAYOUT, OUTSIDE CI
SYNTH_DIR  = $(BUILD_DIR)/synth
PNR_DIR    = $(BUILD_DIR)/pnr
PNR_RESULT = asap7/bslc_slice_128k/base
PNR_CORES ?= 4

# The slice's reset comes from the top's synchronizer and is timed, so the
# slice has constraints of its own.
SLICE_SDC  = syn/constraints/bslc_slice.sdc

synth: tools-check
	mkdir -p $(SYNTH_DIR)
	$(SYNTH_CMD) $(TOP) $(SYNTH_DIR)/$(TOP) BUILD=$(BUILD_PARAM_skewed) \
	  > $(SYNTH_DIR)/$(TOP).log 2>&1 || { tail -n 40 $(SYNTH_DIR)/$(TOP).log; exit 1; }
	@cat $(SYNTH_DIR)/$(TOP)/results.txt

synth-decoupled: tools-check
	mkdir -p $(SYNTH_DIR)
	FILE_LIST=rtl/bslc_decoupled.f $(SYNTH_CMD) $(TOP) $(SYNTH_DIR)/$(TOP)_decoupled \
	  BUILD=$(BUILD_PARAM_decoupled) \
	  > $(SYNTH_DIR)/$(TOP)_decoupled.log 2>&1 || { tail -n 40 $(SYNTH_DIR)/$(TOP)_decoupled.log; exit 1; }
	@cat $(SYNTH_DIR)/$(TOP)_decoupled/results.txt

synth-slice: tools-check
	mkdir -p $(SYNTH_DIR)
	SDC_FILE=$(SLICE_SDC) EQUIV_DIR=$(SYNTH_DIR)/slice_128k/equiv KEEP_UNITS='$(EQUIV_UNITS_skewed)' \
	  $(SYNTH_CMD) bslc_slice $(SYNTH_DIR)/slice_128k \
	  BUILD=$(BUILD_PARAM_skewed) ROWS=128 \
	  > $(SYNTH_DIR)/slice_128k.log 2>&1 || { tail -n 40 $(SYNTH_DIR)/slice_128k.log; exit 1; }
	@cat $(SYNTH_DIR)/slice_128k/results.txt

synth-slice-decoupled: tools-check
	mkdir -p $(SYNTH_DIR)
	SDC_FILE=$(SLICE_SDC) FILE_LIST=rtl/bslc_decoupled.f EQUIV_DIR=$(SYNTH_DIR)/slice_128k_decoupled/equiv \
	  KEEP_UNITS='$(EQUIV_UNITS_decoupled)' $(SYNTH_CMD) bslc_slice $(SYNTH_DIR)/slice_128k_decoupled \
	  BUILD=$(BUILD_PARAM_decoupled) ROWS=128 \
	  > $(SYNTH_DIR)/slice_128k_decoupled.log 2>&1 || { tail -n 40 $(SYNTH_DIR)/slice_128k_decoupled.log; exit 1; }
	@cat $(SYNTH_DIR)/slice_128k_decoupled/results.txt

# One layout per build. Each target fails unless the router leaves no
# violation and setup, hold, recovery and removal slack are all present and at
# least 0 at both corners.
PNR_DIR_skewed        = $(PNR_DIR)
PNR_DIR_decoupled     = $(BUILD_DIR)/pnr_decoupled
PNR_RESULT_skewed     = $(PNR_RESULT)
PNR_RESULT_decoupled  = asap7/bslc_slice_128k_decoupled/base
PNR_CONFIG_skewed     = syn/pnr/config.mk
PNR_CONFIG_decoupled  = syn/pnr/config_decoupled.mk
PNR_NETLIST_skewed    = $(SYNTH_DIR)/slice_128k/bslc_slice.v
PNR_NETLIST_decoupled = $(SYNTH_DIR)/slice_128k_decoupled/bslc_slice.v

pnr: synth-slice
	$(MAKE) pnr-run-skewed

pnr-decoupled: synth-slice-decoupled
	$(MAKE) pnr-run-decoupled

.PHONY: pnr-decoupled pnr-run-skewed pnr-run-decoupled
pnr-run-skewed pnr-run-decoupled: pnr-run-%:
	@test -n "$(FLOW_HOME)" && test -n "$(PNR_EXE)" || { echo "FLOW_HOME or the router is missing"; exit 1; }
	rm -rf $(PNR_DIR_$*) && mkdir -p $(PNR_DIR_$*)
	$(MAKE) -C $(PNR_DIR_$*) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG_$*)) \
	  SLICE_NETLIST=$(abspath $(PNR_NETLIST_$*)) \
	  WORK_HOME=$(abspath $(PNR_DIR_$*)) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES)
	grep -q '"detailedroute__route__drc_errors": 0,' $(PNR_DIR_$*)/logs/$(PNR_RESULT_$*)/5_2_route.json
	awk '{ print } NF != 9 || $$2 != "setup" || $$4 != "hold" || $$6 != "recovery" || $$8 != "removal" { bad = 1 } \
	  { for (i = 3; i <= 9; i += 2) if ($$i !~ /^[0-9]+\.[0-9]+$$/) bad = 1 } END { exit (bad || NR != 2) }' \
	  $(PNR_DIR_$*)/reports/$(PNR_RESULT_$*)/corner_slack.rpt
	@cat $(PNR_DIR_$*)/reports/$(PNR_RESULT_$*)/port_slack.rpt

include syn/equiv/equiv.mk

clean:
	rm -rf $(BUILD_DIR)

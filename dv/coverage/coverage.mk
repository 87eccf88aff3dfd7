# LINE AND BRANCH COVERAGE OF THE RTL, OUTSIDE CI
# The Verilator runs of every top-level and unit line of both builds, then the
# report. COVERAGE_UNITS=0 leaves the unit benches out. The build options are
# those of make verilator. Two models build at once with one compile job
# each, and builds and runs share four cores.
COVERAGE_DIR         ?= $(BUILD_DIR)/coverage
COVERAGE_MIN         ?= 90
COVERAGE_UNITS       ?= 1
COVERAGE_JOBS        ?= 1
COVERAGE_BUILD_SLOTS ?= 2
COVERAGE_UNIT_SLOTS  ?= 4
COVERAGE_RUNS        ?= 4
COVERAGE_CORES       ?= 4
# the output folder of a whole make test, whose simulator logs then give the
# cover points in place of the Verilator runs
COVERAGE_COVER_LOGS  ?=
COVERAGE_BUILD_CORES ?= 2
COVERAGE_NEW         ?= 0
VERILATOR_MIN_FREE_GB ?= 0

coverage:
	@rc=0; start=$$(date +%s); revision=$$(git rev-parse --short HEAD); mkdir -p $(COVERAGE_DIR); \
	VERILATOR=$(VERILATOR) VERILATOR_COVERAGE=1 VERILATOR_JOBS=$(COVERAGE_JOBS) VERILATOR_OPT=$(VERILATOR_OPT) \
	  VERILATOR_BUILD_SLOTS=$(COVERAGE_BUILD_SLOTS) VERILATOR_UNIT_SLOTS=$(COVERAGE_UNIT_SLOTS) \
	  VERILATOR_RUNS=$(COVERAGE_RUNS) \
	  VERILATOR_CORES=$(COVERAGE_CORES) VERILATOR_BUILD_CORES=$(COVERAGE_BUILD_CORES) \
	  VERILATOR_MIN_FREE_GB=$(VERILATOR_MIN_FREE_GB) \
	  VERILATOR_FLAGS='$(VERILATOR_FLAGS)' VERILATOR_REUSE=$(VERILATOR_REUSE) \
	  VERILATOR_UNITS=$(COVERAGE_UNITS) VERILATOR_NEW=$(COVERAGE_NEW) TEST_LIST=$(TEST_LIST) \
	  dv/verilator/run.sh $(COVERAGE_DIR) $(COVERAGE_TESTS) || rc=1; \
	echo "$$(( $$(date +%s) - start )) $$revision" >> $(COVERAGE_DIR)/seconds; \
	$(MAKE) --no-print-directory coverage-report || rc=1; \
	exit $$rc

# the report alone, from the data of the last run
coverage-report:
	$(PYTHON) dv/coverage/coverage.py --data $(COVERAGE_DIR) --list $(TEST_LIST) \
	  --known dv/known_issues.list --exclusions dv/coverage/exclusions.txt \
	  --min $(COVERAGE_MIN) --units $(COVERAGE_UNITS) \
	  $(if $(COVERAGE_COVER_LOGS),--cover-logs $(COVERAGE_COVER_LOGS))

# sources annotated with the merged counts, for finding holes
coverage-annotate:
	verilator_coverage --annotate $(COVERAGE_DIR)/annotate --annotate-min 1 $(COVERAGE_DIR)/rtl.dat

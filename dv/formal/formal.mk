FORMAL_SRC   ?= dv/formal
FORMAL_BUILD ?= $(BUILD_DIR)/formal
FORMAL_JOBS  ?= 2
SBY          ?= sby

# One SymbiYosys file a run: slice control of each build with the cover run
# of the same depth, and the commit-order queue.
FORMAL_PROOFS := skewed skewed-cover decoupled decoupled-cover dopq

.PHONY: formal formal-run formal-fault $(addprefix formal-,$(FORMAL_PROOFS))

# Every proof runs, and the target fails when any of them did not end in
# PASS: a counterexample, an engine error, a time-out or no status at all. A
# cover run passes only when it reaches every cover statement.
# A model in which the front end found multiply driven nets is not the RTL,
# so its proof fails too.
formal:
	@command -v $(SBY) >/dev/null 2>&1 || { echo "formal: $(SBY) not found"; exit 1; }
	@rm -rf $(FORMAL_BUILD) && mkdir -p $(FORMAL_BUILD)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) formal-run; \
	echo "formal: $$(( $$(date +%s) - start )) s in all"
	@bad=0; for p in $(FORMAL_PROOFS); do \
	  status=$$(head -n 1 $(FORMAL_BUILD)/$$p/status 2>/dev/null); \
	  echo "formal: $$p $${status:-NO STATUS}"; \
	  case "$$status" in PASS*) ;; *) bad=1 ;; esac; \
	done; exit $$bad

formal-run: $(addprefix formal-,$(FORMAL_PROOFS))

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@echo "formal: starting $*"; \
	$(SBY) -f $(FORMAL_SRC)/$*.sby -d $(FORMAL_BUILD)/$* > $(FORMAL_BUILD)/$*.log 2>&1; \
	status=$$?; \
	if grep -q "multiple conflicting drivers" $(FORMAL_BUILD)/$*/model/design.log 2>/dev/null; then \
	  echo "formal: $*: the model read from the RTL has multiply driven nets"; \
	  echo "FAIL front end" > $(FORMAL_BUILD)/$*/status; status=1; \
	fi; \
	grep -E "summary: (Elapsed clock|engine_|  failed|counterexample)" $(FORMAL_BUILD)/$*.log | \
	  sed "s/^/formal: $*: /"; \
	exit $$status

# ONE-LINE FAULT ON A COPY
# make formal-fault FAULT_FILE=rtl/... FAULT_OLD='text' FAULT_NEW='text' FAULT_PROOF=skewed FAULT_TEST=rnd
# The texts reach the script through the environment, so they may hold quotes.
FAULT_PROOF ?= -
FAULT_TEST  ?=
export FAULT_FILE FAULT_OLD FAULT_NEW FAULT_PROOF FAULT_TEST

formal-fault:
	SIM_TEMPLATE='$(SIM_TEMPLATE)' dv/formal/fault.sh "$$FAULT_FILE" "$$FAULT_OLD" "$$FAULT_NEW" \
	  "$$FAULT_PROOF" $$FAULT_TEST

# The decoupled runs from reached states.
include $(FORMAL_SRC)/decoupled.mk

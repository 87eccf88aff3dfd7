FORMAL_SRC   ?= dv/formal
FORMAL_BUILD ?= $(BUILD_DIR)/formal
FORMAL_JOBS  ?= 2
SBY          ?= sby

# One SymbiYosys file a run: slice control of each build from reset with its
# cover run, the skewed slice control with maintenance running and from a
# reached state, each with its cover run, and the commit-order queue.
FORMAL_PROOFS := skewed skewed-cover skewed-mnt skewed-mnt-cover skewed-mid skewed-mid-cover \
                 decoupled decoupled-cover dopq

# A staged run is a BMC run that must end on its way point, a counterexample
# to an assertion that the way point is never reached. Its trace gives the
# state that the proofs after it start from.
FORMAL_STAGES := skewed-stage skewed-stage2 skewed-stage3

.PHONY: formal formal-run formal-fault $(addprefix formal-,$(FORMAL_PROOFS) $(FORMAL_STAGES))

# Every proof runs, and the target fails when any of them did not end in
# PASS: a counterexample, an engine error, a time-out or no status at all. A
# cover run passes only when it reaches every cover statement, and a staged
# run only when it reaches its way point.
# A model in which the front end found multiply driven nets is not the RTL,
# so its proof fails too.
formal:
	@command -v $(SBY) >/dev/null 2>&1 || { echo "formal: $(SBY) not found"; exit 1; }
	@rm -rf $(FORMAL_BUILD) && mkdir -p $(FORMAL_BUILD)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) formal-run; \
	echo "formal: $$(( $$(date +%s) - start )) s in all"
	@bad=0; for s in $(FORMAL_STAGES); do \
	  line=$$(cat $(FORMAL_BUILD)/state/$$s.txt 2>/dev/null); \
	  echo "formal: $$s $${line:-did not reach its way point}"; \
	  [ -n "$$line" ] || bad=1; \
	done; \
	for p in $(FORMAL_PROOFS); do \
	  status=$$(head -n 1 $(FORMAL_BUILD)/$$p/status 2>/dev/null); \
	  echo "formal: $$p $${status:-NO STATUS}"; \
	  case "$$status" in PASS*) ;; *) bad=1 ;; esac; \
	done; exit $$bad

formal-run: $(addprefix formal-,$(FORMAL_PROOFS))

# SBY_RUN runs one .sby file into its folder and fails on a bad model. A run
# that starts from a reached state finds it through FV_STATE, which its
# [files] section names.
define SBY_RUN
mkdir -p $(FORMAL_BUILD); \
$(if $(STATE_$*),FV_STATE=$(abspath $(FORMAL_BUILD)/state/$(STATE_$*).il)) \
  $(SBY) -f $(FORMAL_SRC)/$*.sby -d $(FORMAL_BUILD)/$* > $(FORMAL_BUILD)/$*.log 2>&1; \
status=$$?; \
if grep -q "multiple conflicting drivers" $(FORMAL_BUILD)/$*/model/design.log 2>/dev/null; then \
  echo "formal: $*: the model read from the RTL has multiply driven nets"; \
  echo "FAIL front end" > $(FORMAL_BUILD)/$*/status; status=1; \
fi; \
grep -E "summary: (Elapsed clock|engine_|  failed|  reached|counterexample)" $(FORMAL_BUILD)/$*.log | \
  sed "s/^/formal: $*: /"
endef

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@echo "formal: starting $*"; \
	$(SBY_RUN); \
	exit $$status

# A staged run fails as a BMC run when it reaches its way point, so its state
# rule below decides whether it did.
$(addprefix formal-,$(FORMAL_STAGES)): formal-%:
	@echo "formal: starting $*"; \
	$(SBY_RUN); \
	if grep -q "multiple conflicting drivers" $(FORMAL_BUILD)/$*/model/design.log 2>/dev/null; then exit 1; fi

# STATES
# STATE_RULE makes state $(1) from the trace with which staged run $(2)
# reached way point $(3), $(4) steps before it, and notes the reach for the
# summary.
define STATE_RULE
$(FORMAL_BUILD)/state/$(1).il: formal-$(2)
	@mkdir -p $$(dir $$@); rm -f $(FORMAL_BUILD)/state/$(2).txt; \
	dv/formal/from_state.py $$@ --run $(FORMAL_BUILD)/$(2) --reach $(3) --back $(4) > $(FORMAL_BUILD)/state/$(2).out; \
	status=$$$$?; cat $(FORMAL_BUILD)/state/$(2).out; \
	[ $$$$status = 0 ] && mv $(FORMAL_BUILD)/state/$(2).out $(FORMAL_BUILD)/state/$(2).txt
endef

# The stop of the first row rises with a valid entry in the row, the capture
# pass of that row is taken into S0, and two cycles before it commits.
$(eval $(call STATE_RULE,skewed-stop,skewed-stage,r_stage_stop,0))
$(eval $(call STATE_RULE,skewed-capture,skewed-stage2,r_stage_capture,0))
$(eval $(call STATE_RULE,skewed-taking,skewed-stage3,r_capture_takes,2))

STATE_skewed-stage2     := skewed-stop
STATE_skewed-stage3     := skewed-capture
STATE_skewed-mid        := skewed-taking
STATE_skewed-mid-cover  := skewed-taking

formal-skewed-stage2: $(FORMAL_BUILD)/state/skewed-stop.il
formal-skewed-stage3: $(FORMAL_BUILD)/state/skewed-capture.il
formal-skewed-mid formal-skewed-mid-cover: $(FORMAL_BUILD)/state/skewed-taking.il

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

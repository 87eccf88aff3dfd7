MUTANT_DIR    ?= dv/mutants
MUTANT_TABLE  ?= $(MUTANT_DIR)/mutants.tsv
MUTANT_WAIVED ?= $(MUTANT_DIR)/waived.list
MUTANT_PROVED ?= $(MUTANT_DIR)/proved.list
MUTANT_BUILD  ?= $(BUILD_DIR)/mutants
MUTANT_JOBS   ?= 2
MUTANT_FILTER ?= .
# passes of make test on the same sources stand for the clean runs
MUTANT_CLEAN_RESULTS ?= $(BUILD_DIR)/test

.PHONY: mutants mutants-draw

# The draw from the committed candidate list must give exactly the lines of the
# drawn rows. Only the texts are compared, because the file of a row follows its
# line when a file is split, and the runner fails a row whose text is not found
# exactly once in its file. Rows whose id starts with H were added by hand and
# take no part in the draw.
mutants-draw:
	@mkdir -p $(MUTANT_BUILD)
	$(MUTANT_DIR)/draw.sh $(MUTANT_DIR)/candidates.tsv > $(MUTANT_BUILD)/drawn.tsv
	cut -f5 $(MUTANT_BUILD)/drawn.tsv | sort > $(MUTANT_BUILD)/drawn.lines
	grep -v '^#' $(MUTANT_TABLE) | awk -F'\t' '$$1 !~ /^H/' | cut -f6 | sort | \
	  diff - $(MUTANT_BUILD)/drawn.lines

# Each row runs its test on a copy of the tree with the fault applied.
mutants: tools-check mutants-draw
	SIM_TEMPLATE='$(SIM_TEMPLATE)' SIM_RANDOM_INIT='$(SIM_RANDOM_INIT)' \
	  SIM_BUILD_ERROR='$(SIM_BUILD_ERROR)' SIM_RUN_ERROR='$(SIM_RUN_ERROR)' \
	  $(PYTHON) $(MUTANT_DIR)/run_mutants.py --table $(MUTANT_TABLE) --waived $(MUTANT_WAIVED) \
	  --proved $(MUTANT_PROVED) --clean-results $(MUTANT_CLEAN_RESULTS) --out $(MUTANT_BUILD) \
	  --jobs $(MUTANT_JOBS) --filter '$(MUTANT_FILTER)'

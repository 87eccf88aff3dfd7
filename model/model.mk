MODEL_DIR    ?= model
MODEL_BUILD  ?= build/model
MODEL_CC     ?= cc
MODEL_CFLAGS ?= -O2 -mcx16
MODEL_LIMIT  ?= 300
RUMUR        ?= rumur

MODEL_NAMES := bslc_msg bslc_pipe bslc_dec

# A state in which no rule is enabled is a deadlock. Every model bounds its
# requests, so each has a rule that is enabled only once it has drained.
MODEL_RUMUR_FLAGS := --deadlock-detection stuck --pack-state off

.PHONY: model $(addprefix model-,$(MODEL_NAMES))

model: $(addprefix model-,$(MODEL_NAMES))

$(MODEL_BUILD)/%.c: $(MODEL_DIR)/%.m
	@command -v $(RUMUR) >/dev/null 2>&1 || { echo "model: $(RUMUR) not found"; exit 1; }
	@mkdir -p $(MODEL_BUILD)
	$(RUMUR) $(MODEL_RUMUR_FLAGS) --output $@ $<

$(MODEL_BUILD)/%.bin: $(MODEL_BUILD)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# A run that finds an error, leaves a cover property unhit or does not finish
# within the limit fails.
$(addprefix model-,$(MODEL_NAMES)): model-%: $(MODEL_BUILD)/%.bin
	@echo "model: checking $*"
	@timeout $(MODEL_LIMIT) $< > $(MODEL_BUILD)/$*.log 2>&1; status=$$?; \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $(MODEL_BUILD)/$*.log; then \
	  grep -v "states explored\|liveness constraints" $(MODEL_BUILD)/$*.log | tail -n 60; \
	  echo "model: $* failed (exit $$status, log in $(MODEL_BUILD)/$*.log)"; exit 1; \
	fi
	@grep -A2 "State Space Explored" $(MODEL_BUILD)/$*.log | tail -n 1

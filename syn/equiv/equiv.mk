# EQUIVALENCE OF THE SLICE NETLISTS, OUTSIDE CI
# Synthesis of the slice writes the RTL reference and its stages beside the
# netlist, and make pnr leaves the routed netlist. equiv-synth proves the
# synthesized netlist against the reference, and equiv-route proves the routed
# netlist against the synthesized one, so that both together prove the routed
# netlist equal to the RTL. The checker runs from the build folder, because it
# takes only netlists that lie below its own folder.
EQUIV_BUILD   = $(BUILD_DIR)/equiv
EQUIV_THREADS ?= 4
EQUIV_BUDGET  ?= 7200

EQUIV_LIB_DIR   = $(FLOW_HOME)/platforms/asap7/lib/NLDM
EQUIV_CELL_LIBS = AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz
EQUIV_LIBS = $(addprefix $(EQUIV_LIB_DIR)/asap7sc7p5t_,$(EQUIV_CELL_LIBS)) \
  $(addprefix $(EQUIV_LIB_DIR)/,$(addsuffix .lib,$(basename $(notdir $(MACRO_MODELS)))))

# paths below the build folder
equiv_path     = $(patsubst $(BUILD_DIR)/%,%,$(1))
EQUIV_REF      = $(call equiv_path,$(SLICE_EQUIV_DIR)/ref.v)
EQUIV_HINTS    = $(call equiv_path,$(SLICE_EQUIV_DIR)/stages)
EQUIV_SYNTH_V  = $(call equiv_path,$(SYNTH_DIR)/slice_128k/bslc_slice.v)
EQUIV_ROUTE_V  = $(call equiv_path,$(PNR_DIR)/results/$(PNR_RESULT)/6_final.v)
EQUIV_OUT      = $(call equiv_path,$(EQUIV_BUILD))

EQUIV_TEMPLATE_synth = $(EQUIV_JOB_TEMPLATE)
EQUIV_GOLDEN_synth   = $(EQUIV_REF)
EQUIV_NETLIST_synth  = $(EQUIV_SYNTH_V)
EQUIV_INPUTS_synth   = $(EQUIV_REF) $(EQUIV_REF).boxes $(EQUIV_HINTS)/ladder.txt $(EQUIV_SYNTH_V)

EQUIV_TEMPLATE_route = $(EQUIV_NETLIST_JOB_TEMPLATE)
EQUIV_GOLDEN_route   = $(EQUIV_SYNTH_V)
EQUIV_NETLIST_route  = $(EQUIV_ROUTE_V)
EQUIV_INPUTS_route   = $(EQUIV_SYNTH_V) $(EQUIV_ROUTE_V)

.PHONY: equiv equiv-synth equiv-route

equiv: equiv-synth equiv-route

# Only a proof passes. A missing input, a difference, a refused netlist and a
# proof still open when the time budget runs out all fail.
equiv-synth equiv-route: equiv-%:
	@command -v $(EQUIV_TOOL) >/dev/null || { echo "missing tool: $(EQUIV_TOOL)"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@for f in $(addprefix $(BUILD_DIR)/,$(EQUIV_INPUTS_$*)) $(EQUIV_LIBS); do \
	  test -e $$f || { echo "equiv: $$f is missing (make pnr writes the inputs)"; exit 1; }; \
	done
	@mkdir -p $(EQUIV_BUILD)
	@rm -f $(EQUIV_BUILD)/$*.json $(EQUIV_BUILD)/$*.log $(EQUIV_BUILD)/$*.out
	@echo "equiv: $(EQUIV_NETLIST_$*) against $(EQUIV_GOLDEN_$*), job $(EQUIV_BUILD)/$*.yaml"
	@sed -e "s|{golden}|$(EQUIV_GOLDEN_$*)|" -e "s|{boxes}|$(EQUIV_REF).boxes|g" \
	  -e "s|{netlist}|$(EQUIV_NETLIST_$*)|" -e "s|{top}|bslc_slice|g" \
	  -e "s|{libraries}|$(foreach l,$(EQUIV_LIBS),'$(l)',)|" -e "s|,\]|]|" \
	  -e "s|{hints}|$(EQUIV_HINTS)|" -e "s|{threads}|$(EQUIV_THREADS)|" \
	  -e "s|{budget}|$(EQUIV_BUDGET)|" -e "s|{report}|$(EQUIV_OUT)/$*.json|" \
	  -e "s|{log}|$(EQUIV_OUT)/$*.log|" \
	  $(EQUIV_TEMPLATE_$*) > $(EQUIV_BUILD)/$*.yaml
	@cd $(BUILD_DIR) && $(EQUIV_CMD) $(EQUIV_OUT)/$*.yaml > $(EQUIV_OUT)/$*.out 2>&1; \
	  status=$$?; tail -n 3 $(EQUIV_OUT)/$*.log; \
	  if [ $$status -ne 0 ]; then echo "equiv: $* netlist not proved (exit $$status)"; exit 1; fi
	@echo "equiv: $* netlist proved equal to $(EQUIV_GOLDEN_$*)"

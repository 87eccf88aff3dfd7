# EQUIVALENCE OF THE SLICE NETLISTS, OUTSIDE CI
# Synthesis of the slice keeps the units below as modules and writes the
# elaborated design with the same modules beside the netlist. equiv-synth
# proves each unit of the netlist against its reference, then the slice top
# with the units as boxes, in both builds. equiv-route proves the routed
# netlist against the synthesized one, so that both together prove the routed
# netlist equal to the RTL. The checker runs from the build folder, because it
# takes only netlists that lie below its own folder.
EQUIV_BUILD   = $(BUILD_DIR)/equiv
EQUIV_THREADS ?= 3
EQUIV_BUDGET  ?= 7200
EQUIV_UNIT_BUDGET ?= 1200
EQUIV_ONLY    ?=

# UNITS
# A unit holds no other unit, so bslc_sdat_pa and bslc_sdat_lenc, which sit
# both in the data unit's top and inside its units, stay in their parents.
# The swap engines exist in the skewed build only.
EQUIV_UNITS_DATA = bslc_sdat_wdb bslc_sdat_wbuf bslc_sdat_dopq bslc_sdat_fill bslc_sdat_rfetch \
  bslc_sdat_issue bslc_sdat_check bslc_sdat_wq bslc_sdat_rsp
EQUIV_UNITS_skewed = bslc_sctl_issue bslc_sctl_pipe bslc_sctl_mshr bslc_sctl_wbt bslc_sctl_retry \
  bslc_sctl_poison bslc_sctl_prng bslc_sctl_reloc bslc_sctl_decide bslc_sctl_mnt bslc_sctl_dopq \
  bslc_sctl_occ bslc_sdat_swap $(EQUIV_UNITS_DATA)
EQUIV_UNITS_decoupled = bslc_sctl_issue bslc_sctl_pipe bslc_sctl_rptr bslc_sctl_mshr bslc_sctl_wbt \
  bslc_sctl_dlock bslc_sctl_draw bslc_sctl_retry bslc_sctl_poison bslc_sctl_prng bslc_sctl_dec_reloc \
  bslc_sctl_dec_decide bslc_sctl_mnt bslc_sctl_dopq bslc_sctl_occ $(EQUIV_UNITS_DATA)

EQUIV_LIB_DIR   = $(FLOW_HOME)/platforms/asap7/lib/NLDM
EQUIV_CELL_LIBS = AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz
EQUIV_LIBS = $(addprefix $(EQUIV_LIB_DIR)/asap7sc7p5t_,$(EQUIV_CELL_LIBS)) \
  $(addprefix $(EQUIV_LIB_DIR)/,$(addsuffix .lib,$(basename $(notdir $(MACRO_MODELS)))))

# SYNTHESIZED AND ROUTED NETLISTS, BY BUILD
EQUIV_SLICE_skewed    = $(SYNTH_DIR)/slice_128k
EQUIV_SLICE_decoupled = $(SYNTH_DIR)/slice_128k_decoupled
EQUIV_ROUTED_skewed    = $(PNR_DIR_skewed)/results/$(PNR_RESULT_skewed)/6_final.v
EQUIV_ROUTED_decoupled = $(PNR_DIR_decoupled)/results/$(PNR_RESULT_decoupled)/6_final.v

# paths below the build folder
equiv_path = $(patsubst $(BUILD_DIR)/%,%,$(1))

.PHONY: equiv equiv-synth equiv-route equiv-route-decoupled \
  equiv-synth-skewed equiv-synth-decoupled equiv-route-skewed

equiv: equiv-synth equiv-route

equiv-synth: equiv-synth-skewed equiv-synth-decoupled

equiv-route: equiv-route-skewed

# Only a proof passes. A missing input, a difference, a refused netlist and a
# proof still open when the time budget runs out all fail, and a unit that is
# not proved is listed with its reason.
equiv-synth-skewed equiv-synth-decoupled: equiv-synth-%:
	@command -v $(EQUIV_TOOL) >/dev/null || { echo "missing tool: $(EQUIV_TOOL)"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(EQUIV_BUILD)/$*
	EQUIV_REF_CMD='$(EQUIV_REF_CMD)' EQUIV_CMD='$(EQUIV_CMD)' \
	  EQUIV_JOB_TEMPLATE=$(EQUIV_JOB_TEMPLATE) \
	  $(PYTHON) syn/equiv/units.py --build-dir $(BUILD_DIR) \
	  --netlist $(EQUIV_SLICE_$*)/bslc_slice.v --elaborated $(EQUIV_SLICE_$*)/equiv/elaborated.v \
	  --hints $(EQUIV_SLICE_$*)/equiv/stages \
	  --top bslc_slice --units '$(EQUIV_UNITS_$*)' --out $(EQUIV_BUILD)/$* \
	  --libs $(EQUIV_LIBS) --threads $(EQUIV_THREADS) --budget $(EQUIV_UNIT_BUDGET) --only '$(EQUIV_ONLY)'

equiv-route-skewed equiv-route-decoupled: equiv-route-%:
	@command -v $(EQUIV_TOOL) >/dev/null || { echo "missing tool: $(EQUIV_TOOL)"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@for f in $(EQUIV_SLICE_$*)/bslc_slice.v $(EQUIV_ROUTED_$*) $(EQUIV_LIBS); do \
	  test -e $$f || { echo "equiv: $$f is missing (make pnr writes the inputs)"; exit 1; }; \
	done
	@mkdir -p $(EQUIV_BUILD)
	@rm -f $(EQUIV_BUILD)/route_$*.json $(EQUIV_BUILD)/route_$*.log $(EQUIV_BUILD)/route_$*.out
	@echo "equiv: $(EQUIV_ROUTED_$*) against $(EQUIV_SLICE_$*)/bslc_slice.v"
	@sed -e "s|{golden}|$(call equiv_path,$(EQUIV_SLICE_$*)/bslc_slice.v)|" \
	  -e "s|{netlist}|$(call equiv_path,$(EQUIV_ROUTED_$*))|" -e "s|{top}|bslc_slice|g" \
	  -e "s|{libraries}|$(foreach l,$(EQUIV_LIBS),'$(l)',)|" -e "s|,\]|]|" \
	  -e "s|{threads}|$(EQUIV_THREADS)|" -e "s|{budget}|$(EQUIV_BUDGET)|" \
	  -e "s|{report}|$(call equiv_path,$(EQUIV_BUILD))/route_$*.json|" \
	  -e "s|{log}|$(call equiv_path,$(EQUIV_BUILD))/route_$*.log|" \
	  $(EQUIV_NETLIST_JOB_TEMPLATE) > $(EQUIV_BUILD)/route_$*.yaml
	@cd $(BUILD_DIR) && $(EQUIV_CMD) $(call equiv_path,$(EQUIV_BUILD))/route_$*.yaml \
	  > $(call equiv_path,$(EQUIV_BUILD))/route_$*.out 2>&1; \
	  status=$$?; tail -n 3 $(call equiv_path,$(EQUIV_BUILD))/route_$*.log; \
	  if [ $$status -ne 0 ]; then echo "equiv: routed $* netlist not proved (exit $$status)"; exit 1; fi
	@echo "equiv: routed $* netlist proved equal to the synthesized one"

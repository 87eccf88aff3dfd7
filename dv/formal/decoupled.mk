# DECOUPLED RUNS FROM REACHED STATES
# A directed walk of the decoupled harness (bslc_fv_walk_dec) wraps the
# data-entry pointer, starts a rekey and stops row 0. Two of its states start
# a proof and a cover run each: STOPPED, with the capture of row 0 still
# waiting, and CAPTURED, just after that capture has committed.
DEC_STATE_RUNS := decoupled-stopped decoupled-stopped-cover decoupled-captured decoupled-captured-cover
DEC_STATE      := $(FORMAL_BUILD)/state
DEC_MODEL      := $(DEC_STATE)/decoupled-model
DEC_WALK_SCOPE := bslc_fv_walk_dec.u_fv
DEC_STOPPED    := 418
DEC_CAPTURED   := 442

FORMAL_PROOFS += $(DEC_STATE_RUNS)

.PHONY: $(addprefix formal-,$(DEC_STATE_RUNS))

formal-run: $(addprefix formal-,$(DEC_STATE_RUNS))

# The model of decoupled.sby, built by a run of one step. The walk trace is
# completed against it and replayed on it.
$(DEC_MODEL)/model/design.il:
	@mkdir -p $(DEC_STATE); \
	sed -e 's/^depth .*/depth 1/' $(FORMAL_SRC)/decoupled.sby > $(DEC_MODEL).sby; \
	$(SBY) -f $(DEC_MODEL).sby -d $(DEC_MODEL) > $(DEC_MODEL).log 2>&1 || \
	  { echo "formal: the decoupled model was not built, see $(DEC_MODEL)/logfile.txt"; exit 1; }

# The walk is simulated on the same passes, and an assertion that fails on
# the way stops it.
$(DEC_STATE)/decoupled-walk.vcd: $(FORMAL_SRC)/bslc_fv_walk_dec.sv $(FORMAL_SRC)/decoupled-walk.ys
	@mkdir -p $(DEC_STATE); \
	grep -v bslc_idf_cipher.v rtl/bslc_decoupled.f > $(DEC_STATE)/decoupled-walk.f; \
	yosys -q -l $(DEC_STATE)/decoupled-walk.log -p "read_slang -U SYNTHESIS -D FORMAL \
	  -f $(DEC_STATE)/decoupled-walk.f -f $(FORMAL_SRC)/sctl_dec.f $(FORMAL_SRC)/bslc_fv_walk_dec.sv \
	  --top bslc_fv_walk_dec; script $(FORMAL_SRC)/decoupled-walk.ys; \
	  sim -clock clk -n 450 -zinit -hdlname -assert -vcd $@" > /dev/null 2>&1 || \
	  { echo "formal: the decoupled walk failed, see $(DEC_STATE)/decoupled-walk.log"; rm -f $@; exit 1; }

# The way points hold in the walk, or the states would not be the ones the
# runs below were sized for.
$(DEC_STATE)/decoupled-walk-full.vcd: $(DEC_STATE)/decoupled-walk.vcd $(DEC_MODEL)/model/design.il
	@$(FORMAL_SRC)/walk_trace.py $(DEC_MODEL)/model/design.il $< $(DEC_WALK_SCOPE) $@ \
	  --expect $(DEC_STOPPED):u_sctl.u_draw.draw_seq_phase_q=0 \
	  --expect $(DEC_STOPPED):u_sctl.u_reloc.reloc_stop_q=1 \
	  --expect $(DEC_STOPPED):u_sctl.u_reloc.reloc_wait_q=5 \
	  --expect $(DEC_STOPPED):u_sctl.u_reloc.reloc_capture_busy_q=0 \
	  --expect $(DEC_STOPPED):u_sctl.u_reloc.trk_busy_q=0 \
	  --expect $(DEC_CAPTURED):u_sctl.u_reloc.reloc_ptr_q=1 \
	  --expect $(DEC_CAPTURED):u_sctl.u_reloc.trk_busy_q=4156091

# The walk sends lines above the four of the proofs, because the pointer
# cannot wrap without lines leaving the cache, so the replay waives that
# assumption. The runs from the states keep it.
$(DEC_STATE)/decoupled-stopped.il: DEC_CYCLES := $(DEC_STOPPED)
$(DEC_STATE)/decoupled-captured.il: DEC_CYCLES := $(DEC_CAPTURED)
$(DEC_STATE)/decoupled-stopped.il $(DEC_STATE)/decoupled-captured.il: $(DEC_STATE)/decoupled-walk-full.vcd
	@$(FORMAL_SRC)/from_state.py $@ --run $(DEC_MODEL) --trace $< --scope $(DEC_WALK_SCOPE) \
	  --cycles $(DEC_CYCLES) --waive a_four_lines

formal-decoupled-stopped formal-decoupled-stopped-cover: $(DEC_STATE)/decoupled-stopped.il
formal-decoupled-stopped formal-decoupled-stopped-cover: DEC_RUN_STATE := decoupled-stopped
formal-decoupled-captured formal-decoupled-captured-cover: $(DEC_STATE)/decoupled-captured.il
formal-decoupled-captured formal-decoupled-captured-cover: DEC_RUN_STATE := decoupled-captured

$(addprefix formal-,$(DEC_STATE_RUNS)): formal-%:
	@echo "formal: starting $*"; \
	FV_STATE=$(abspath $(DEC_STATE)/$(DEC_RUN_STATE).il) \
	  $(SBY) -f $(FORMAL_SRC)/$*.sby -d $(FORMAL_BUILD)/$* > $(FORMAL_BUILD)/$*.log 2>&1; \
	status=$$?; \
	grep -E "summary: (Elapsed clock|engine_|  failed|  reached|counterexample)" $(FORMAL_BUILD)/$*.log | \
	  sed "s/^/formal: $*: /"; \
	exit $$status

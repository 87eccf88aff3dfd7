GLS_DIR      = $(BUILD_DIR)/gls
GLS_BUILD    = skewed
GLS_ROWS     = 64
GLS_MSHRS    = 64
GLS_WBTS     = 64
GLS_TB_TOP   = bslc_tb_rows64
GLS_TEST     = rnd
GLS_SEED     = 1
GLS_PLUSARGS = +TEST=$(GLS_TEST)
GLS_LIMIT    = 10800
GLS_THREADS  = 4

GLS_NETLIST  = $(GLS_DIR)/synth/$(TOP).v
GLS_GATES    = $(GLS_DIR)/$(TOP)_netlist.v
GLS_LOG      = $(GLS_DIR)/$(GLS_TEST).log
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS    = $(sort $(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(GLS_CELL_DIR)/empty.v
GLS_SOURCES  = $(shell find rtl syn/constraints syn/macros -type f) tools/synth.tcl
GLS_DEFINES  = +define+BSLC_GLS_BUILD=$(BUILD_PARAM_$(GLS_BUILD)) +define+BSLC_GLS_ROWS=$(GLS_ROWS) \
  +define+BSLC_GLS_MSHRS=$(GLS_MSHRS) +define+BSLC_GLS_WBTS=$(GLS_WBTS)

.PHONY: gls gls-synth

# REDUCED TOP
gls-synth: $(GLS_NETLIST)

$(GLS_NETLIST): $(GLS_SOURCES) | tools-check
	mkdir -p $(GLS_DIR)
	FILE_LIST=rtl/bslc_$(GLS_BUILD).f THREADS=$(GLS_THREADS) $(SYNTH_CMD) $(TOP) $(GLS_DIR)/synth \
	  BUILD=$(BUILD_PARAM_$(GLS_BUILD)) ROWS=$(GLS_ROWS) MSHRS=$(GLS_MSHRS) WBTS=$(GLS_WBTS) \
	  > $(GLS_DIR)/synth.log 2>&1 || { tail -n 40 $(GLS_DIR)/synth.log; rm -f $@; exit 1; }
	@cat $(GLS_DIR)/synth/results.txt

# The testbench instantiates bslc_top with its parameters, so the netlist is
# renamed and placed inside a wrapper of that name.
$(GLS_GATES): $(GLS_NETLIST)
	sed -e 's/^module $(TOP)(/module $(TOP)_netlist(/' $< > $@
	@grep -q '^module $(TOP)_netlist(' $@ || { echo "gls: no module $(TOP) in $<"; rm -f $@; exit 1; }

# ONE TOP-LEVEL TEST ON THE NETLIST
# It passes on exit 0 with the test's pass line and the checker's summary of
# at least one checked cycle and no unknown control output.
gls: $(GLS_GATES) | tools-check
	@for f in $(GLS_CELLS) $(MACRO_MODELS); do \
	  test -f $$f || { echo "gls: missing cell or macro model $$f"; exit 1; }; \
	done
	@echo "gls: $(GLS_TEST) on the netlist, log in $(GLS_LOG)"
	@timeout $(GLS_LIMIT) $(GLS_SIM_CMD) -f dv/gls/gls.f $(GLS_DEFINES) $(GLS_GATES) \
	  $(addprefix -v ,$(GLS_CELLS) $(MACRO_MODELS)) --top $(GLS_TB_TOP) --seed $(GLS_SEED) \
	  $(GLS_PLUSARGS) > $(GLS_LOG) 2>&1; status=$$?; \
	if [ $$status -ne 0 ] || ! grep -q '^TEST PASSED $(GLS_TEST)$$' $(GLS_LOG) || \
	   ! grep -Eq '^GLS CONTROLS [1-9][0-9]* cycles checked, 0 with an unknown output' $(GLS_LOG); then \
	  grep -v '^\s*$$' $(GLS_LOG) | tail -n 40; \
	  echo "gls: $(GLS_TEST) failed on the netlist (exit $$status, log in $(GLS_LOG))"; exit 1; \
	fi
	@grep -h '^TEST PASSED\|^GLS CONTROLS' $(GLS_LOG)

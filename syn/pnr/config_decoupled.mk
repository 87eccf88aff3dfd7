# DECOUPLED SLICE
# The decoupled slice at ROWS=128 takes the settings of the skewed one. Its
# reverse-pointer array adds 16 register-file macros of the tag kind, whose
# pins are also on one edge, so they go into the hook's columns beside the tag
# macros, four columns in all.
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

export DESIGN_NICKNAME = bslc_slice_128k_decoupled
export SDC_FILE        = $(REPO_DIR)/syn/constraints/bslc_slice.sdc

export EDGE_MACRO_PATTERNS = *u_tag_ram* *u_rptr_ram*
export EDGE_MACRO_COLUMNS  = 4

+incdir+rtl/include
rtl/common/bslc_rr_arb.v
dv/unit/common/tb_rr_arb_case.sv
dv/unit/common/tb_rr_arb.sv

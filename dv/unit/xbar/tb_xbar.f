+incdir+rtl/include
rtl/common/bslc_rr_arb.v
rtl/xbar/bslc_xbar_sarb.v
rtl/xbar/bslc_xbar_parb.v
rtl/xbar/bslc_xbar.v
dv/checkers/bslc_xbar_chk.sv
dv/unit/xbar/tb_xbar.sv

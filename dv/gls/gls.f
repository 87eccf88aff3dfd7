+define+BSLC_TB_NETLIST
-f dv/top.f
dv/gls/bslc_gls_top.sv
dv/gls/bslc_gls_xchk.sv

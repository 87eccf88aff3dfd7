+incdir+rtl/include
+incdir+rtl/slice/ctrl
rtl/slice/ctrl/bslc_sctl_dopq.v
dv/checkers/bslc_sctl_dopq_chk.sv
dv/formal/bslc_fv_dopq.sv

+incdir+rtl/include
+incdir+rtl/slice/ctrl
rtl/slice/ctrl/bslc_sctl_mshr.v
rtl/slice/ctrl/bslc_sctl_wbt.v
dv/checkers/bslc_sctl_mshr_chk.sv
dv/checkers/bslc_sctl_wbt_chk.sv
dv/checkers/bslc_sctl_wbt_dlock_chk.sv
dv/unit/sctl/tb_sctl_mshr_dec.sv

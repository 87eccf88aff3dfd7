+incdir+rtl/include
+incdir+rtl/slice/ctrl
rtl/slice/ctrl/bslc_sctl_dlock.v
dv/checkers/bslc_sctl_dlock_chk.sv
dv/unit/sctl/tb_sctl_dlock.sv

+incdir+rtl/include
+incdir+rtl/slice/ctrl
rtl/slice/ctrl/bslc_sctl_decide_repair.v
rtl/slice/ctrl/bslc_sctl_decide_limit.v
dv/unit/sctl/tb_sctl_repair.sv

+incdir+rtl/include
+incdir+rtl/slice/ctrl
rtl/common/bslc_ram_1r1w.v
rtl/slice/ctrl/bslc_sctl_occ.v
dv/unit/sctl/tb_sctl_occ.sv

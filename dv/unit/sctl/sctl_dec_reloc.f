+incdir+rtl/include
+incdir+rtl/slice/ctrl
rtl/slice/ctrl/bslc_sctl_dec_reloc.v
dv/checkers/bslc_sctl_dec_reloc_chk.sv
dv/unit/sctl/tb_sctl_dec_reloc.sv

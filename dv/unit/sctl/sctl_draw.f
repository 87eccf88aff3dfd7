+incdir+rtl/include
+incdir+rtl/slice/ctrl
rtl/idf/bslc_idf_cipher.v
rtl/slice/ctrl/bslc_sctl_prng.v
rtl/slice/ctrl/bslc_sctl_draw.v
dv/checkers/bslc_sctl_draw_chk.sv
dv/unit/sctl/tb_sctl_draw.sv

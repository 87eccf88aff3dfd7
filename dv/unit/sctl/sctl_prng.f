+incdir+rtl/include
rtl/idf/bslc_idf_cipher.v
rtl/slice/ctrl/bslc_sctl_prng.v
dv/unit/sctl/tb_sctl_prng.sv

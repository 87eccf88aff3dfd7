+incdir+rtl/include
rtl/idf/bslc_idf_cipher.v
rtl/idf/bslc_idf.v
dv/unit/idf/tb_idf.sv

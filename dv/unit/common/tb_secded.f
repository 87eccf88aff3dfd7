+incdir+rtl/include
rtl/common/bslc_secded_enc.v
rtl/common/bslc_secded_dec.v
dv/unit/common/tb_secded_case.sv
dv/unit/common/tb_secded.sv

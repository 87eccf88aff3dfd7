+incdir+rtl/include
rtl/common/bslc_ram_1r1w.v
rtl/common/bslc_ram_1rw.v
dv/unit/common/tb_ram_1r1w_case.sv
dv/unit/common/tb_ram_1rw_case.sv
dv/unit/common/tb_ram.sv

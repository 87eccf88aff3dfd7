+incdir+rtl/include
+define+SYNTHESIS
syn/macros/fakeram7_2048x39.v
syn/macros/fakeram7_256x256.v
syn/macros/fakeram7_256x32.v
syn/macros/fakeram7_128x64.v
syn/macros/fakeram7_64x256.v
syn/macros/fakeregfile_32x46.v
syn/macros/fakeregfile_64x64.v
syn/macros/fakeregfile_128x64.v
rtl/common/bslc_ram_1r1w.v
rtl/common/bslc_ram_1rw.v
dv/unit/common/tb_ram_1r1w_case.sv
dv/unit/common/tb_ram_1rw_case.sv
dv/unit/common/tb_ram.sv

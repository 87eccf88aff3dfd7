+incdir+rtl/include
+incdir+dv/checkers
rtl/top/bslc_keyctl.v
dv/checkers/bslc_keyctl_chk.sv
dv/checkers/bslc_cover_keyctl.sv
dv/unit/regs/tb_keyctl.sv

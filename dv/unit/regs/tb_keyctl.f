+incdir+rtl/include
rtl/top/bslc_keyctl.v
dv/checkers/bslc_keyctl_chk.sv
dv/unit/regs/tb_keyctl.sv

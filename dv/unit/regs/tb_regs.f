+incdir+rtl/include
rtl/regs/bslc_regs.v
dv/unit/regs/tb_regs.sv

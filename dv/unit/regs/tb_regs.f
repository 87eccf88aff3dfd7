+incdir+rtl/include
+incdir+dv/checkers
rtl/regs/bslc_regs_ecc.v
rtl/regs/bslc_regs_irq.v
rtl/regs/bslc_regs_cnt.v
rtl/regs/bslc_regs_mnt.v
rtl/regs/bslc_regs.v
dv/checkers/bslc_regs_chk.sv
dv/checkers/bslc_regs_mnt_chk.sv
dv/checkers/bslc_cover_count.sv
dv/unit/regs/tb_regs.sv

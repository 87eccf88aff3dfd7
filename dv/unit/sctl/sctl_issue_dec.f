+incdir+rtl/include
+incdir+rtl/slice/ctrl
rtl/common/bslc_fifo.v
rtl/slice/ctrl/bslc_sctl_issue.v
dv/checkers/bslc_fifo_chk.sv
dv/unit/sctl/tb_sctl_issue_dec.sv

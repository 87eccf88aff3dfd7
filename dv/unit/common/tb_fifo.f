+incdir+rtl/include
rtl/common/bslc_fifo.v
dv/checkers/bslc_fifo_chk.sv
dv/unit/common/tb_fifo_case.sv
dv/unit/common/tb_fifo.sv

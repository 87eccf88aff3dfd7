+incdir+rtl/include
+incdir+rtl/port
rtl/common/bslc_fifo.v
rtl/common/bslc_rr_arb.v
rtl/common/bslc_ram_1r1w.v
rtl/port/bslc_port_hash.v
rtl/port/bslc_port_walk.v
rtl/port/bslc_port_rd_split.v
rtl/port/bslc_port_rd_ctl.v
rtl/port/bslc_port_rob.v
rtl/port/bslc_port_ptb.v
rtl/port/bslc_port_wr_ctl.v
rtl/port/bslc_port_wbuf.v
rtl/port/bslc_port_voq.v
rtl/port/bslc_port.v
dv/checkers/bslc_fifo_chk.sv
dv/checkers/bslc_port_chk.sv
dv/unit/port/tb_bslc_port.sv
dv/unit/port/tb_port_tests.sv

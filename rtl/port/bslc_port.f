+incdir+rtl/include
+incdir+rtl/port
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

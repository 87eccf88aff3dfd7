+incdir+rtl/include
+incdir+rtl/slice/data
+define+TB_SDAT_ROWS=1024
rtl/common/bslc_fifo.v
rtl/common/bslc_ram_1r1w.v
rtl/common/bslc_ram_1rw.v
rtl/common/bslc_secded_enc.v
rtl/common/bslc_secded_dec.v
rtl/slice/data/bslc_sdat_pa.v
rtl/slice/data/bslc_sdat_wdb.v
rtl/slice/data/bslc_sdat_dopq.v
rtl/slice/data/bslc_sdat_fill.v
rtl/slice/data/bslc_sdat_wbuf.v
rtl/slice/data/bslc_sdat_ldec.v
rtl/slice/data/bslc_sdat_lenc.v
rtl/slice/data/bslc_sdat_rfetch.v
rtl/slice/data/bslc_sdat_issue.v
rtl/slice/data/bslc_sdat_check.v
rtl/slice/data/bslc_sdat_rsp.v
rtl/slice/data/bslc_sdat_retire.v
rtl/slice/data/bslc_sdat_swap.v
rtl/slice/data/bslc_sdat_wq.v
rtl/slice/data/bslc_sdat.v
dv/checkers/bslc_fifo_chk.sv
dv/checkers/bslc_sdat_chk.sv
dv/unit/sdat/tb_sdat_mem.sv
dv/unit/sdat/tb_sdat.sv

+incdir+rtl/include
+incdir+rtl/slice/ctrl
+incdir+rtl/slice/data
rtl/common/bslc_fifo.v
rtl/common/bslc_ram_1r1w.v
rtl/common/bslc_ram_1rw.v
rtl/common/bslc_secded_enc.v
rtl/common/bslc_secded_dec.v
rtl/idf/bslc_idf_cipher.v
rtl/idf/bslc_idf.v
rtl/slice/ctrl/bslc_sctl_mshr.v
rtl/slice/ctrl/bslc_sctl_retry.v
rtl/slice/ctrl/bslc_sctl_wbt.v
rtl/slice/ctrl/bslc_sctl_poison.v
rtl/slice/ctrl/bslc_sctl_prng.v
rtl/slice/ctrl/bslc_sctl_dopq.v
rtl/slice/ctrl/bslc_sctl_occ.v
rtl/slice/ctrl/bslc_sctl_issue.v
rtl/slice/ctrl/bslc_sctl_pipe.v
rtl/slice/ctrl/bslc_sctl_reloc.v
rtl/slice/ctrl/bslc_sctl_lookup.v
rtl/slice/ctrl/bslc_sctl_decide_mnt.v
rtl/slice/ctrl/bslc_sctl_decide_chain.v
rtl/slice/ctrl/bslc_sctl_decide_ecc.v
rtl/slice/ctrl/bslc_sctl_decide_repair.v
rtl/slice/ctrl/bslc_sctl_decide_limit.v
rtl/slice/ctrl/bslc_sctl_decide.v
rtl/slice/ctrl/bslc_sctl_mnt.v
rtl/slice/ctrl/bslc_sctl_core.v
rtl/slice/ctrl/bslc_sctl.v
rtl/slice/data/bslc_sdat.v
rtl/slice/data/bslc_sdat_dopq.v
rtl/slice/data/bslc_sdat_fill.v
rtl/slice/data/bslc_sdat_ldec.v
rtl/slice/data/bslc_sdat_lenc.v
rtl/slice/data/bslc_sdat_rfetch.v
rtl/slice/data/bslc_sdat_issue.v
rtl/slice/data/bslc_sdat_check.v
rtl/slice/data/bslc_sdat_rsp.v
rtl/slice/data/bslc_sdat_retire.v
rtl/slice/data/bslc_sdat_swap.v
rtl/slice/data/bslc_sdat_wq.v
rtl/slice/data/bslc_sdat_pa.v
rtl/slice/data/bslc_sdat_wbuf.v
rtl/slice/data/bslc_sdat_wdb.v
rtl/slice/bslc_slice.v
dv/checkers/bslc_fifo_chk.sv
dv/checkers/bslc_sctl_chk.sv
dv/checkers/bslc_sctl_mshr_chk.sv
dv/checkers/bslc_sctl_wbt_chk.sv
dv/checkers/bslc_sctl_mnt_chk.sv
dv/checkers/bslc_sdat_chk.sv
dv/unit/sctl/tb_slice.sv

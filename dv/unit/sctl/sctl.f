+incdir+rtl/include
+incdir+rtl/slice/ctrl
rtl/common/bslc_fifo.v
rtl/common/bslc_ram_1r1w.v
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
dv/checkers/bslc_fifo_chk.sv
dv/checkers/bslc_sctl_chk.sv
dv/checkers/bslc_sctl_mshr_chk.sv
dv/checkers/bslc_sctl_wbt_chk.sv
dv/checkers/bslc_sctl_mnt_chk.sv
dv/checkers/bslc_sctl_retry_chk.sv
dv/unit/sctl/tb_sctl.sv

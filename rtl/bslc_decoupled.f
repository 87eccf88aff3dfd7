+define+BSLC_DECOUPLED
+incdir+rtl/include
+incdir+rtl/port
+incdir+rtl/slice/ctrl
+incdir+rtl/slice/data
rtl/common/bslc_fifo.v
rtl/common/bslc_rr_arb.v
rtl/top/bslc_dnmux.v
rtl/top/bslc_keyctl.v
rtl/port/bslc_port_walk.v
rtl/port/bslc_port_rd_ctl.v
rtl/port/bslc_port_hash.v
rtl/port/bslc_port_rd_split.v
rtl/common/bslc_ram_1r1w.v
rtl/port/bslc_port_rob.v
rtl/port/bslc_port_ptb.v
rtl/port/bslc_port_voq.v
rtl/port/bslc_port_wbuf.v
rtl/port/bslc_port_wr_ctl.v
rtl/port/bslc_port.v
rtl/regs/bslc_regs_ecc.v
rtl/regs/bslc_regs_irq.v
rtl/regs/bslc_regs_cnt.v
rtl/regs/bslc_regs_mnt.v
rtl/regs/bslc_regs.v
rtl/common/bslc_rst_sync.v
rtl/idf/bslc_idf_cipher.v
rtl/idf/bslc_idf.v
rtl/slice/ctrl/bslc_sctl_dopq.v
rtl/common/bslc_secded_enc.v
rtl/common/bslc_secded_dec.v
rtl/slice/ctrl/bslc_sctl_issue.v
rtl/slice/ctrl/bslc_sctl_pipe.v
rtl/slice/ctrl/bslc_sctl_dec_reloc.v
rtl/slice/ctrl/bslc_sctl_rptr.v
rtl/slice/ctrl/bslc_sctl_dec_rank.v
rtl/slice/ctrl/bslc_sctl_dec_lookup.v
rtl/slice/ctrl/bslc_sctl_dec_commit.v
rtl/slice/ctrl/bslc_sctl_dec_decide_mnt.v
rtl/slice/ctrl/bslc_sctl_dec_decide_chain.v
rtl/slice/ctrl/bslc_sctl_decide_ecc.v
rtl/slice/ctrl/bslc_sctl_decide_repair.v
rtl/slice/ctrl/bslc_sctl_decide_limit.v
rtl/slice/ctrl/bslc_sctl_dec_decide.v
rtl/slice/ctrl/bslc_sctl_mnt.v
rtl/slice/ctrl/bslc_sctl_mshr.v
rtl/slice/ctrl/bslc_sctl_occ.v
rtl/slice/ctrl/bslc_sctl_poison.v
rtl/slice/ctrl/bslc_sctl_prng.v
rtl/slice/ctrl/bslc_sctl_retry.v
rtl/slice/ctrl/bslc_sctl_wbt.v
rtl/slice/ctrl/bslc_sctl_draw.v
rtl/slice/ctrl/bslc_sctl_dlock.v
rtl/slice/ctrl/bslc_sctl_core.v
rtl/slice/ctrl/bslc_sctl_dec.v
rtl/common/bslc_ram_1rw.v
rtl/slice/data/bslc_sdat_dopq.v
rtl/slice/data/bslc_sdat_pa.v
rtl/slice/data/bslc_sdat_fill.v
rtl/slice/data/bslc_sdat_ldec.v
rtl/slice/data/bslc_sdat_lenc.v
rtl/slice/data/bslc_sdat_wbuf.v
rtl/slice/data/bslc_sdat_wdb.v
rtl/slice/data/bslc_sdat_rfetch.v
rtl/slice/data/bslc_sdat_issue.v
rtl/slice/data/bslc_sdat_check.v
rtl/slice/data/bslc_sdat_rsp.v
rtl/slice/data/bslc_sdat_retire.v
rtl/slice/data/bslc_sdat_wq.v
rtl/slice/data/bslc_sdat.v
rtl/slice/bslc_slice.v
rtl/xbar/bslc_xbar_parb.v
rtl/xbar/bslc_xbar_sarb.v
rtl/xbar/bslc_xbar.v
rtl/top/bslc_fabric.v
rtl/top/bslc_top.v

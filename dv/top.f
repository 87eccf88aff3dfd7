+incdir+dv/tests
dv/model/bslc_tb_pkg.sv
dv/bfm/bslc_axi_mst_bfm.sv
dv/bfm/bslc_axi_mem_bfm.sv
dv/bfm/bslc_apb_bfm.sv
dv/bfm/bslc_key_bfm.sv
dv/checkers/bslc_top_chk.sv
dv/tb/bslc_tb.sv

dv/checkers/bslc_sctl_dec_chk.sv

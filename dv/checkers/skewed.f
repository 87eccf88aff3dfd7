dv/checkers/bslc_sctl_chk.sv

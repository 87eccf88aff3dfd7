+define+BSLC_DECOUPLED
dv/formal/bslc_fv_idf_cipher.sv
dv/checkers/bslc_sctl_resid_chk.sv
dv/checkers/bslc_sctl_dec_excl_chk.sv
dv/checkers/bslc_sctl_bij_chk.sv
dv/formal/bslc_fv_sctl.sv

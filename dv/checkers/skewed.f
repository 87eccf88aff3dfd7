dv/checkers/bslc_sctl_chk.sv
dv/checkers/bslc_sctl_excl_chk.sv
dv/checkers/bslc_sctl_env_bind.sv

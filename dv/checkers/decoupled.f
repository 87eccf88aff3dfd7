dv/checkers/bslc_sctl_dec_chk.sv
dv/checkers/bslc_sctl_draw_chk.sv
dv/checkers/bslc_sctl_dec_reloc_chk.sv
dv/checkers/bslc_sctl_wbt_dlock_chk.sv
dv/checkers/bslc_sctl_dlock_chk.sv
dv/checkers/bslc_sctl_dec_excl_chk.sv
dv/checkers/bslc_sctl_bij_chk.sv
dv/checkers/bslc_sctl_dec_env_bind.sv

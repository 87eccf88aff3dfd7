dv/checkers/bslc_fifo_chk.sv
dv/checkers/bslc_port_chk.sv
dv/checkers/bslc_xbar_chk.sv
dv/checkers/bslc_sctl_mshr_chk.sv
dv/checkers/bslc_sctl_wbt_chk.sv
dv/checkers/bslc_sctl_mnt_chk.sv
dv/checkers/bslc_sdat_chk.sv
dv/checkers/bslc_keyctl_chk.sv
dv/checkers/bslc_regs_chk.sv
dv/checkers/bslc_regs_mnt_chk.sv
dv/checkers/bslc_sctl_retry_chk.sv
dv/checkers/bslc_sctl_resid_chk.sv
dv/checkers/bslc_sctl_dopq_chk.sv
dv/checkers/bslc_sctl_env_chk.sv
dv/checkers/bslc_sctl_limit_chk.sv

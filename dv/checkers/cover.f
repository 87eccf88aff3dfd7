+incdir+dv/checkers
dv/checkers/bslc_cover_ctrl.sv
dv/checkers/bslc_cover_data.sv
dv/checkers/bslc_cover_top.sv
dv/checkers/bslc_cover_count.sv
dv/checkers/bslc_cover_keyctl.sv

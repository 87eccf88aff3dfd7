dv/checkers/bslc_cover_dec.sv

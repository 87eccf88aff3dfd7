dv/checkers/bslc_cover_skewed.sv

-f rtl/bslc_skewed.f
-f dv/top.f
-f dv/checkers/units.f
-f dv/checkers/skewed.f

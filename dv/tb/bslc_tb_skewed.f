-f rtl/bslc_skewed.f
-f dv/top.f
-f dv/checkers/units.f
-f dv/checkers/skewed.f
-f dv/checkers/cover.f
-f dv/checkers/cover_skewed.f

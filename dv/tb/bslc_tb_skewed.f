-f rtl/bslc_skewed.f
-f dv/top.f

+define+BSLC_TB_BUILD=1
-f rtl/bslc_decoupled.f
-f dv/top.f
-f dv/checkers/units.f
+incdir+dv/tests
-f dv/checkers/decoupled.f
-f dv/checkers/cover.f
-f dv/checkers/cover_decoupled.f

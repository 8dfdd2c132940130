-F mth.f
-GM=8
-GIN_W=14
-GTAPS=15
-GDERIV2=0
--top mth_top

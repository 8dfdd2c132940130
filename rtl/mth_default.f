-F mth.f
-GM=8
-GIN_W=12
-GTAPS=23
-GDERIV2=1
--top mth_top

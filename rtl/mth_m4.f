-F mth.f
-GM=4
-GIN_W=12
-GTAPS=31
-GDERIV2=1
--top mth_top

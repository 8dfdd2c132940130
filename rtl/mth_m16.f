-F mth.f
-GM=16
-GIN_W=12
-GTAPS=31
-GDERIV2=1
--top mth_top

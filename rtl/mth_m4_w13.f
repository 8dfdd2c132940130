-F mth.f
-GM=4
-GIN_W=13
-GTAPS=23
-GDERIV2=1
--top mth_top

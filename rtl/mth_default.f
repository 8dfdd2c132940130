// Default build. Verilator, slang and read_slang all take this list with -F.
-F mth.f
-GM=8
-GIN_W=12
-GTAPS=23
-GDERIV2=1
--top mth_top

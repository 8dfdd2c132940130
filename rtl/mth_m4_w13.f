// Thirteen-bit input on four channels. Verilator, slang and read_slang all take this list with -F.
-F mth.f
-GM=4
-GIN_W=13
-GTAPS=23
-GDERIV2=1
--top mth_top

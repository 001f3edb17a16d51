-F ../../../rtl/akt_common.f
-F ../../../rtl/network/files.f
-F ../../../rtl/network/checkers.f
akt_network_tb.sv

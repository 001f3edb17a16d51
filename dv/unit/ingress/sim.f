-F ../../../rtl/akt_common.f
-F ../../../rtl/ingress/files.f
-F ../../../rtl/ingress/checkers.f
akt_link_ingress_tb.sv

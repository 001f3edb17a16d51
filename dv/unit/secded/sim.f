../../../rtl/akt_pkg.sv
akt_secded_tb.sv

../../../rtl/akt_pkg.sv
../../../rtl/bank/akt_secded_encode.sv
../../../rtl/bank/akt_secded_decode.sv
akt_secded_tb.sv

# The data and pointer codes of the banks: clean words pass, every single
# error is corrected and every double error is flagged, for any word and any
# error positions. The harness is combinational, so one step proves it.
[tasks]
codes

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang akt_pkg.sv akt_secded_encode.sv akt_secded_decode.sv akt_secded_formal.sv --top akt_secded_formal
prep -top akt_secded_formal

[files]
../../rtl/akt_pkg.sv
../../rtl/bank/akt_secded_encode.sv
../../rtl/bank/akt_secded_decode.sv
akt_secded_formal.sv

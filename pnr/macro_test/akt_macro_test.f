../../rtl/ram/akt_ram_1r1w.sv
akt_macro_test.sv

../rtl/akt_pkg.sv
../rtl/bank/akt_alloc_if.sv
../rtl/bank/akt_cell_allocator.sv

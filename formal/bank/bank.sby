# Cell ownership of one bank front end and its allocator, by k-induction on
# a package cut down to 4 cells. The allocator's link-RAM row width follows
# the cell width, because the stand-in link RAM gives every cell a row of its
# own.
[tasks]
cells
reach

[options]
~reach: mode prove
~reach: depth 1
reach: mode cover
reach: depth 24

[engines]
~reach: smtbmc bitwuzla
reach: smtbmc yices

[script]
!sed -e 's/BankCells = 2048;/BankCells = 4;/' -e 's/CellW = 11;/CellW = 2;/' akt_pkg.sv > akt_pkg_cells.sv
!grep -q 'BankCells = 4;' akt_pkg_cells.sv && grep -q 'CellW = 2;' akt_pkg_cells.sv
!sed -e 's/LinkRowW = 9;/LinkRowW = CellW;/' akt_cell_allocator.sv > akt_cell_allocator_cells.sv
!grep -q 'LinkRowW = CellW;' akt_cell_allocator_cells.sv
read_slang akt_pkg_cells.sv akt_cfg_if.sv akt_net_if.sv akt_quota_if.sv akt_dir_wr_if.sv akt_walk_if.sv akt_splice_if.sv akt_stat_if.sv akt_ecc_if.sv akt_alloc_if.sv akt_ram_1rw.sv akt_secded_encode.sv akt_secded_decode.sv akt_link_ram_cells.sv akt_bank_frontend.sv akt_cell_allocator_cells.sv akt_bank_formal.sv --top akt_bank_formal
prep -top akt_bank_formal
memory_map
opt_clean

[files]
../../rtl/akt_pkg.sv
../../rtl/if/akt_cfg_if.sv
../../rtl/if/akt_net_if.sv
../../rtl/if/akt_quota_if.sv
../../rtl/if/akt_dir_wr_if.sv
../../rtl/if/akt_walk_if.sv
../../rtl/if/akt_splice_if.sv
../../rtl/if/akt_stat_if.sv
../../rtl/if/akt_ecc_if.sv
../../rtl/bank/akt_alloc_if.sv
../../rtl/ram/akt_ram_1rw.sv
../../rtl/bank/akt_secded_encode.sv
../../rtl/bank/akt_secded_decode.sv
../../rtl/bank/akt_bank_frontend.sv
../../rtl/bank/akt_cell_allocator.sv
akt_link_ram_cells.sv
akt_bank_formal.sv

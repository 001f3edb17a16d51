../../../rtl/akt_pkg.sv
../../../rtl/if/akt_cfg_if.sv
../../../rtl/if/akt_dir_wr_if.sv
../../../rtl/if/akt_ecc_if.sv
../../../rtl/if/akt_net_if.sv
../../../rtl/if/akt_quota_if.sv
../../../rtl/if/akt_splice_if.sv
../../../rtl/if/akt_stat_if.sv
../../../rtl/if/akt_walk_if.sv
../../../rtl/ram/akt_ram_1rw.sv
../../../rtl/ram/akt_ram_1r1w.sv
../../../rtl/macro_models/fakeram7_2048x39.sv
../../../rtl/macro_models/fakeregfile_128x64.sv
-F ../../../rtl/bank/files.f
-F ../../../rtl/bank/checkers.f
akt_bank_tb.sv

../rtl/akt_pkg.sv
../rtl/if/akt_cfg_if.sv
../rtl/if/akt_net_if.sv
../rtl/if/akt_quota_if.sv
../rtl/if/akt_dir_wr_if.sv
../rtl/if/akt_walk_if.sv
../rtl/if/akt_splice_if.sv
../rtl/if/akt_stat_if.sv
../rtl/if/akt_ecc_if.sv
../rtl/bank/akt_alloc_if.sv
../rtl/ram/akt_ram_1rw.sv
../rtl/ram/akt_ram_1r1w.sv
../rtl/bank/akt_secded_data_encode.sv
../rtl/bank/akt_secded_data_decode.sv
../rtl/bank/akt_secded_link_encode.sv
../rtl/bank/akt_secded_link_decode.sv
../rtl/bank/akt_link_ram.sv
../rtl/bank/akt_bank_frontend.sv

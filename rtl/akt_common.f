akt_pkg.sv
if/akt_cfg_if.sv
if/akt_dir_rd_if.sv
if/akt_dir_wr_if.sv
if/akt_ecc_if.sv
if/akt_lane_if.sv
if/akt_net_if.sv
if/akt_pin_if.sv
if/akt_quota_if.sv
if/akt_splice_if.sv
if/akt_stat_if.sv
if/akt_trig_if.sv
if/akt_walk_if.sv
if/akt_xing_if.sv
if/akt_mask_if.sv
if/akt_mon_if.sv
ram/akt_ram_1rw.sv
ram/akt_ram_1r1w.sv

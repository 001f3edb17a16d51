# Directory, collector and trigger unit at 2 banks, an 8-slot ring and 2
# triggers, the banks, matcher and builder left free, on a package with
# narrow crossings, bcids, orbits, ids and list fields. The writes task leaves
# the trigger unit out and proves the closes for any pins by k-induction. The
# pins, order and progress tasks prove the pin rules, the hand-off order and
# the hand-off bound by k-induction, each with its lemmas of the trigger unit.
# The pins task holds for any lag of g behind NOW. The waits task reaches the
# progress task's start condition, with a trigger waiting in it, and is not
# part of make formal.
[tasks]
writes
pins
order
progress
waits
reach

[options]
writes: mode prove
writes: depth 2
pins: mode prove
pins: depth 3
order: mode prove
order: depth 3
progress: mode prove
progress: depth 3
waits: mode cover
waits: depth 20
reach: mode cover
reach: depth 20

[engines]
pins: smtbmc bitwuzla
~pins: smtbmc yices

[script]
!sed -e 's/XingW = 32;/XingW = 12;/' -e 's/XingLowW = 16;/XingLowW = 10;/' -e 's/OrbitW = 32;/OrbitW = 2;/' -e 's/TrigIdW = 32;/TrigIdW = 2;/' -e 's/BcidW = 12;/BcidW = 4;/' -e 's/LatencyW = 12;/LatencyW = 4;/' -e 's/CellW = 11;/CellW = 2;/' -e 's/ListCountW = 12;/ListCountW = 2;/' -e 's/DropW = 12;/DropW = 2;/' akt_pkg.sv > akt_pkg_narrow.sv
!grep -c -E ' (XingW = 12|XingLowW = 10|OrbitW = 2|TrigIdW = 2|BcidW = 4|LatencyW = 4|CellW = 2|ListCountW = 2|DropW = 2);' akt_pkg_narrow.sv | grep -qx 9
writes: read_slang -D WRITES akt_pkg_narrow.sv akt_cfg_if.sv akt_xing_if.sv akt_dir_wr_if.sv akt_dir_rd_if.sv akt_pin_if.sv akt_splice_if.sv akt_quota_if.sv akt_trig_if.sv akt_stat_if.sv akt_ram_1r1w.sv akt_crossing_directory.sv akt_garbage_collector.sv akt_trigger_intake.sv akt_trigger_unit.sv akt_directory_formal.sv --top akt_directory_formal
pins: read_slang -D PINS -D LEMMAS akt_pkg_narrow.sv akt_cfg_if.sv akt_xing_if.sv akt_dir_wr_if.sv akt_dir_rd_if.sv akt_pin_if.sv akt_splice_if.sv akt_quota_if.sv akt_trig_if.sv akt_stat_if.sv akt_ram_1r1w.sv akt_crossing_directory.sv akt_garbage_collector.sv akt_trigger_intake.sv akt_trigger_unit.sv akt_directory_formal.sv --top akt_directory_formal
order: read_slang -D ORDER -D ORDER_GHOST -D LEMMAS akt_pkg_narrow.sv akt_cfg_if.sv akt_xing_if.sv akt_dir_wr_if.sv akt_dir_rd_if.sv akt_pin_if.sv akt_splice_if.sv akt_quota_if.sv akt_trig_if.sv akt_stat_if.sv akt_ram_1r1w.sv akt_crossing_directory.sv akt_garbage_collector.sv akt_trigger_intake.sv akt_trigger_unit.sv akt_directory_formal.sv --top akt_directory_formal
progress: read_slang -D PROGRESS -D ORDER_GHOST -D LEMMAS akt_pkg_narrow.sv akt_cfg_if.sv akt_xing_if.sv akt_dir_wr_if.sv akt_dir_rd_if.sv akt_pin_if.sv akt_splice_if.sv akt_quota_if.sv akt_trig_if.sv akt_stat_if.sv akt_ram_1r1w.sv akt_crossing_directory.sv akt_garbage_collector.sv akt_trigger_intake.sv akt_trigger_unit.sv akt_directory_formal.sv --top akt_directory_formal
waits: read_slang -D PROGRESS -D ORDER_GHOST -D LEMMAS akt_pkg_narrow.sv akt_cfg_if.sv akt_xing_if.sv akt_dir_wr_if.sv akt_dir_rd_if.sv akt_pin_if.sv akt_splice_if.sv akt_quota_if.sv akt_trig_if.sv akt_stat_if.sv akt_ram_1r1w.sv akt_crossing_directory.sv akt_garbage_collector.sv akt_trigger_intake.sv akt_trigger_unit.sv akt_directory_formal.sv --top akt_directory_formal
reach: read_slang akt_pkg_narrow.sv akt_cfg_if.sv akt_xing_if.sv akt_dir_wr_if.sv akt_dir_rd_if.sv akt_pin_if.sv akt_splice_if.sv akt_quota_if.sv akt_trig_if.sv akt_stat_if.sv akt_ram_1r1w.sv akt_crossing_directory.sv akt_garbage_collector.sv akt_trigger_intake.sv akt_trigger_unit.sv akt_directory_formal.sv --top akt_directory_formal
prep -top akt_directory_formal
memory_map
opt_clean

[files]
../../rtl/akt_pkg.sv
../../rtl/if/akt_cfg_if.sv
../../rtl/if/akt_xing_if.sv
../../rtl/if/akt_dir_wr_if.sv
../../rtl/if/akt_dir_rd_if.sv
../../rtl/if/akt_pin_if.sv
../../rtl/if/akt_splice_if.sv
../../rtl/if/akt_quota_if.sv
../../rtl/if/akt_trig_if.sv
../../rtl/if/akt_stat_if.sv
../../rtl/ram/akt_ram_1r1w.sv
../../rtl/directory/akt_crossing_directory.sv
../../rtl/directory/akt_garbage_collector.sv
../../rtl/directory/akt_trigger_intake.sv
../../rtl/directory/akt_trigger_unit.sv
akt_directory_formal.sv

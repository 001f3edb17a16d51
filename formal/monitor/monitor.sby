# One pixel monitor in two parts, each with every input free apart from the
# register block's own rules. The unique task proves by induction at depth 2,
# with lemmas of the write in flight, that no pixel sits in two mask entries
# or in two candidates, with the map's hits and nominations free. The
# conserve task proves by induction at depth 2, with lemmas of the map's
# pipeline, that each write and each read of a tracked region's row carries
# its hits tapped since the last clear less those missed, for counts below
# 2^32 - 2. The reach tasks show writes meeting inserts, confirmations,
# forwarding at both distances, a clear in flight and a read taking the port
# by force, the last with a read wait of 4 cycles rather than 16. A full
# table takes 16 writes, so only the simulation covers it.
[tasks]
unique
conserve
reach_table
reach_map

[options]
unique: mode prove
unique: depth 2
conserve: mode prove
conserve: depth 2
reach_table: mode cover
reach_table: depth 12
reach_map: mode cover
reach_map: depth 16

[engines]
smtbmc bitwuzla

[script]
unique: read_slang -D UNIQUE akt_pkg.sv akt_pixel_mask.sv akt_pixel_candidates.sv akt_monitor_table_formal.sv --top akt_monitor_table_formal
reach_table: read_slang -D REACH akt_pkg.sv akt_pixel_mask.sv akt_pixel_candidates.sv akt_monitor_table_formal.sv --top akt_monitor_table_formal
conserve: read_slang -D CONSERVE -D LEMMAS akt_pkg.sv akt_ram_1r1w.sv fakeregfile_128x64.sv akt_pixel_map.sv akt_monitor_map_formal.sv --top akt_monitor_map_formal
reach_map: read_slang -D REACH -G READ_WAIT=4 akt_pkg.sv akt_ram_1r1w.sv fakeregfile_128x64.sv akt_pixel_map.sv akt_monitor_map_formal.sv --top akt_monitor_map_formal
unique: prep -top akt_monitor_table_formal
reach_table: prep -top akt_monitor_table_formal
conserve: prep -top akt_monitor_map_formal
reach_map: prep -top akt_monitor_map_formal

[files]
../../rtl/akt_pkg.sv
../../rtl/ram/akt_ram_1r1w.sv
../../rtl/macro_models/fakeregfile_128x64.sv
../../rtl/monitor/akt_pixel_mask.sv
../../rtl/monitor/akt_pixel_map.sv
../../rtl/monitor/akt_pixel_candidates.sv
akt_monitor_table_formal.sv
akt_monitor_map_formal.sv

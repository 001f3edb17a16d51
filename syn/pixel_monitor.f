../rtl/akt_pkg.sv
../rtl/ram/akt_ram_1r1w.sv
../rtl/monitor/akt_pixel_mask.sv
../rtl/monitor/akt_pixel_map.sv
../rtl/monitor/akt_pixel_candidates.sv
../rtl/monitor/akt_pixel_monitor.sv

akt_pixel_mask.sv
akt_pixel_map.sv
akt_pixel_candidates.sv
akt_pixel_monitor.sv
akt_pixel_monitors.sv

akt_pixel_monitor_checker.sv
akt_pixel_monitor_cover.sv
akt_pixel_monitors_checker.sv

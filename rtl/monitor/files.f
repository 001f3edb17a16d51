akt_pixel_monitor.sv
akt_pixel_monitors.sv

-F ../../../rtl/akt_common.f
-F ../../../rtl/macro_models/models.f
-F ../../../rtl/monitor/files.f
-F ../../../rtl/monitor/checkers.f
akt_pixel_monitor_tb.sv
akt_pixel_monitors_tb.sv

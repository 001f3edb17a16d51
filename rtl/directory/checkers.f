akt_crossing_directory_checker.sv
akt_garbage_collector_checker.sv
akt_garbage_collector_cover.sv
akt_trigger_intake_checker.sv
akt_trigger_intake_cover.sv
akt_trigger_unit_checker.sv
akt_trigger_unit_cover.sv

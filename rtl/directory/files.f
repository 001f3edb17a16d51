akt_crossing_directory.sv
akt_garbage_collector.sv
akt_trigger_intake.sv
akt_trigger_unit.sv

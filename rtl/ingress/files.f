akt_crossing_counter.sv
akt_lock_extension.sv
akt_lane_successor.sv
akt_link_lane.sv
akt_close_horizon.sv
akt_link_ingress.sv

akt_link_ingress_checker.sv
akt_link_lane_checker.sv
akt_link_ingress_cover.sv

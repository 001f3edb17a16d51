akt_link_ingress_checker.sv
akt_link_ingress_cover.sv

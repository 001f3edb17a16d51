akt_link_ingress_checker.sv

akt_switch_element_checker.sv
akt_network_checker.sv
akt_network_cover.sv

akt_switch_element.sv
akt_network.sv

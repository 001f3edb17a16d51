# Proofs of the 4-port network, each step assuming the ones before it
[tasks]
lemmas
waits
bound
intact

[options]
mode prove
lemmas: depth 3
waits: depth 12
bound: depth 3
intact: depth 3

[engines]
smtbmc yices

[script]
lemmas: read_slang -G STEP=0 akt_pkg.sv akt_net_if.sv akt_switch_element.sv akt_network.sv akt_network_formal.sv --top akt_network_formal
waits: read_slang -G STEP=1 akt_pkg.sv akt_net_if.sv akt_switch_element.sv akt_network.sv akt_network_formal.sv --top akt_network_formal
bound: read_slang -G STEP=2 akt_pkg.sv akt_net_if.sv akt_switch_element.sv akt_network.sv akt_network_formal.sv --top akt_network_formal
intact: read_slang -G STEP=3 akt_pkg.sv akt_net_if.sv akt_switch_element.sv akt_network.sv akt_network_formal.sv --top akt_network_formal
prep -top akt_network_formal

[files]
../../rtl/akt_pkg.sv
../../rtl/if/akt_net_if.sv
../../rtl/network/akt_switch_element.sv
../../rtl/network/akt_network.sv
akt_network_formal.sv

-F ../../rtl/akt.f
-F ../../rtl/sim.f
akt_top_port_checker.sv

-F ../sim.f

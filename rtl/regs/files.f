akt_regs_counters.sv
akt_regs.sv

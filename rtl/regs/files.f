akt_regs_counters.sv
akt_ecc_regs.sv
akt_regs_read.sv
akt_regs_monitor.sv
akt_regs.sv

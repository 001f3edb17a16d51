akt_regs_checker.sv
akt_regs_cover.sv
akt_ecc_regs_checker.sv
akt_regs_monitor_checker.sv

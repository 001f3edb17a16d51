akt_regs_checker.sv
akt_regs_cover.sv

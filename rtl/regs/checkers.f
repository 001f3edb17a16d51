akt_regs_checker.sv

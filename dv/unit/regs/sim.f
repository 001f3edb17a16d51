-F ../../../rtl/akt_common.f
-F ../../../rtl/regs/files.f
-F ../../../rtl/regs/checkers.f
akt_regs_tb.sv

`verilator_config

// The package holds constants for every unit, the testbenches and software,
// so one build never reads all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/akt_pkg.sv"

// The data macro is 39 bits wide and the RAM wrapper stores 32 of them. The
// seven spare bits are kept for ECC and are not read yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ram/akt_ram_1rw.sv" -match "*macro_rdata*"

`verilator_config

// The package holds constants for every unit, the testbenches and software,
// so one build never reads all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/akt_pkg.sv"

// Linted alone, the RAM wrapper keeps its default width of 32 bits and leaves
// the top seven bits of the 39-bit data macro unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ram/akt_ram_1rw.sv" -match "*macro_rdata*"

// The pixel monitors are not connected in the top level yet, so nothing
// reads the lanes' side of the mask interface there.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/akt_mask_if.sv" -match "*'now'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/akt_mask_if.sv" -match "*'tap_data'*"

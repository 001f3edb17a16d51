`verilator_config

// A unit linted alone drives and reads only its own side of each interface.
lint_off -rule UNDRIVEN -file "*rtl/if/*.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv"

// A unit has no single top, so its modules, the RAM wrappers and the macro
// models are all roots.
lint_off -rule MULTITOP

`verilator_config

// The minimum tree reads and writes one array at other indices, which the
// model builder takes for a loop. It only costs evaluation passes.
lint_off -rule UNOPTFLAT -file "*rtl/directory/akt_crossing_directory.sv" -match "*node*"

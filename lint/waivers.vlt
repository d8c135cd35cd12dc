// =============================================================================
// waivers.vlt : lint waivers with their reasons
// =============================================================================

`verilator_config

// The package holds constants for every unit and build, and one unit uses few
lint_off -rule UNUSEDPARAM -file "*oq_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*oq_seu_pkg.sv"

// A gap count reader takes the whole hit data and returns one of its counts
lint_off -rule UNUSEDSIGNAL -file "*oq_pkg.sv" -match "*function variable*'counts'*"

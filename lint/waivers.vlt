// =============================================================================
// waivers.vlt : lint waivers with their reasons
// =============================================================================

`verilator_config

// The package holds constants for every unit and build, and one unit uses few
lint_off -rule UNUSEDPARAM -file "*oq_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*oq_seu_pkg.sv"

// The fast-command decoder names its bit-offset width OFFSET_W, as the package
// now names the trigger window offset
lint_off -rule VARHIDDEN -file "*oq_fastcmd.sv" -match "*OFFSET_W*"

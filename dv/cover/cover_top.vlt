// =============================================================================
// cover_top.vlt : no coverage points in the top-level testbench
// =============================================================================

`verilator_config

// The top-level runs are the longest of make coverage, so the testbench's
// own statements carry no counters
coverage_off -file "*dv/common/*"
coverage_off -file "*dv/top/*"

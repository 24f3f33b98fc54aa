// ============================================================================
// coverage.vlt : keep line coverage to the RTL
// ============================================================================
`verilator_config

// Testbench, checkers and macro models
coverage_off -file "dv/*"
coverage_off -file "syn/*"

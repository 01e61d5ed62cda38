// =============================================================================
// coverage.vlt: coverage points on the RTL only
// =============================================================================

`verilator_config

// Testbench code is left uninstrumented, which keeps the bench binaries small
coverage_off -file "dv/*"

// =============================================================================
// waivers.vlt: project-wide lint waivers
// =============================================================================

`verilator_config

// Assertions disable on rst_ni, which the linter counts as a synchronous use
// of the asynchronous reset. The flops themselves use it only asynchronously.
lint_off -rule SYNCASYNCNET

// The package holds the constants of every unit, and a single unit or build
// uses only some of them.
lint_off -rule UNUSEDPARAM -file "*wsc_pkg.sv"

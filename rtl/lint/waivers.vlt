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

// The arithmetic package holds its width-generic functions in classes
// named for the operation, which the file name rule takes for misplaced
// declarations
lint_off -rule DECLFILENAME -file "*wsc_arith_pkg.sv" -match "*CLASS name*"

// The shared package gives a coefficient set its tap count through a class
// of its own, which the same rule takes for a misplaced declaration
lint_off -rule DECLFILENAME -file "*wsc_pkg.sv" -match "*CLASS name*"

// Several units name a local shift width SHIFT_W, which hides the row shift
// width of the package. Each unit means its own, and none of them reads the
// package value.
lint_off -rule VARHIDDEN -file "*wsc_adapt_pkg.sv" -match "*SHIFT_W*"
lint_off -rule VARHIDDEN -file "*wsc_mon_taps.sv" -match "*SHIFT_W*"
lint_off -rule VARHIDDEN -file "*wsc_agc.sv" -match "*SHIFT_W*"
lint_off -rule VARHIDDEN -file "*wsc_freq_est.sv" -match "*SHIFT_W*"
lint_off -rule VARHIDDEN -file "*wsc_freq_angle.sv" -match "*SHIFT_W*"

// The blind error unit reads the format and epoch of the tag, not the delay
// report that the pilot unit uses
lint_off -rule UNUSEDSIGNAL -file "*wsc_blind_error.sv" -match "*x_tag_i*"

// The registers show the low four bits of the 6-bit coefficient epoch
lint_off -rule UNUSEDSIGNAL -file "*wsc_apb_regs.sv" -match "*epoch_i*"
lint_off -rule UNUSEDSIGNAL -file "*wsc_mon_taps.sv" -match "*epoch_q*"

# =============================================================================
# coef_ops.sby: coefficient operations, unbounded by abc pdr
# =============================================================================
# Requests of the control unit, the load window, the event counters and the
# arbitration of the gradient engine at T = 3, wired as in the slice.
# Unbounded: abc pdr proves every assertion for all reachable states. The
# task cover reaches every cover of the bench by bounded model checking.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL --unroll-limit=1000000 --top wsc_fv_coef_ops wsc_pkg.sv wsc_arith_pkg.sv wsc_adapt_pkg.sv wsc_sine_tables_pkg.sv wsc_grad_rotate.sv wsc_grad_accum.sv wsc_coef_window.sv wsc_coef_ops.sv wsc_event_counters.sv wsc_coef_arb_checker.sv wsc_coef_request_checker.sv wsc_fv_coef_ops.sv
prep -top wsc_fv_coef_ops
memory_map
opt -fast

[files]
../../rtl/include/wsc_assert.svh
../../rtl/pkg/wsc_pkg.sv
../../rtl/pkg/wsc_arith_pkg.sv
../../rtl/adapt/wsc_adapt_pkg.sv
../../rtl/pkg/wsc_sine_tables_pkg.sv
../../rtl/adapt/wsc_grad_rotate.sv
../../rtl/adapt/wsc_grad_accum.sv
../../rtl/ctrl/wsc_coef_window.sv
../../rtl/ctrl/wsc_coef_ops.sv
../../rtl/ctrl/wsc_event_counters.sv
wsc_coef_arb_checker.sv
wsc_coef_request_checker.sv
wsc_fv_coef_ops.sv

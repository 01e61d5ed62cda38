# =============================================================================
# increment_sat.sby: gain shift, leakage and increment saturation
# =============================================================================
# Increment unit of the gradient engine at T = 3 with free gradients, gains,
# leakage, DPC terms and accumulators (saturated, as their units give them).
# Unbounded: k-induction by smtbmc with bitwuzla, which closes at depth 2.
# The task cover reaches every cover of the bench by bounded model checking.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL --unroll-limit=1000000 --top wsc_fv_increment wsc_pkg.sv wsc_arith_pkg.sv wsc_adapt_pkg.sv wsc_grad_increment.sv wsc_increment_sat_checker.sv wsc_fv_increment.sv
prep -top wsc_fv_increment
memory_map
opt -fast

[files]
../../rtl/include/wsc_assert.svh
../../rtl/pkg/wsc_pkg.sv
../../rtl/pkg/wsc_arith_pkg.sv
../../rtl/adapt/wsc_adapt_pkg.sv
../../rtl/adapt/wsc_grad_increment.sv
wsc_increment_sat_checker.sv
wsc_fv_increment.sv

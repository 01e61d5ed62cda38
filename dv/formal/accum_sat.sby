# =============================================================================
# accum_sat.sby: accumulator, coefficient and rotation saturation
# =============================================================================
# Accumulators of the gradient engine with the rotation at T = 3 and free
# increments, staging words, operations and angles. Unbounded: k-induction
# by smtbmc with bitwuzla, which closes at depth 2. The task cover reaches
# every cover of the bench by bounded model checking.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL --unroll-limit=1000000 --top wsc_fv_accum wsc_pkg.sv wsc_arith_pkg.sv wsc_adapt_pkg.sv wsc_sine_tables_pkg.sv wsc_grad_rotate.sv wsc_grad_accum.sv wsc_accum_sat_checker.sv wsc_rotate_sat_checker.sv wsc_fv_accum.sv
prep -top wsc_fv_accum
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
wsc_accum_sat_checker.sv
wsc_rotate_sat_checker.sv
wsc_fv_accum.sv

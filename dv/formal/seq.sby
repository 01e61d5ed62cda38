# =============================================================================
# seq.sby: acquisition sequencer, unbounded by abc pdr
# =============================================================================
# Sequencer with its load request, acknowledged as the gradient engine does.
# Unbounded: abc pdr proves every assertion for all reachable states. The
# task progress holds every assertion but the hunt retry bound, and the task
# retries holds that bound alone. The task cover reaches every state, the
# retries of the hunt and the exits of SEQ_RESUME by bounded model checking.

[tasks]
progress
retries
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 14

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL --top wsc_fv_seq wsc_pkg.sv wsc_coef_window.sv wsc_seq.sv wsc_seq_checker.sv wsc_fv_seq.sv
prep -top wsc_fv_seq
memory_map
opt -fast
progress: chformal -assert -remove c:*.retries_bounded_a
retries: chformal -assert -remove c:*_a c:*.retries_bounded_a %d

[files]
../../rtl/include/wsc_assert.svh
../../rtl/pkg/wsc_pkg.sv
../../rtl/ctrl/wsc_coef_window.sv
../../rtl/ctrl/wsc_seq.sv
wsc_seq_checker.sv
wsc_fv_seq.sv

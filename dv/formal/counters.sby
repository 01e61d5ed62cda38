# =============================================================================
# counters.sby: event flags and saturating event counters
# =============================================================================
# The sixteen 32-bit counters, the flags and the interrupt with free events,
# clears and mask writes. Unbounded: k-induction by smtbmc with yices, which
# closes at depth 2. The task cover narrows the counters to four bits, so
# that a count reaches all ones within its depth, and reaches every cover
# of the bench by bounded model checking.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
prove: read_slang -DFORMAL --top wsc_fv_counters wsc_pkg.sv wsc_event_counters.sv wsc_counter_checker.sv wsc_fv_counters.sv
cover: read_slang -DFORMAL -G WIDTH=4 --top wsc_fv_counters wsc_pkg.sv wsc_event_counters.sv wsc_counter_checker.sv wsc_fv_counters.sv
prep -top wsc_fv_counters
memory_map
opt -fast

[files]
../../rtl/include/wsc_assert.svh
../../rtl/pkg/wsc_pkg.sv
../../rtl/ctrl/wsc_event_counters.sv
wsc_counter_checker.sv
wsc_fv_counters.sv

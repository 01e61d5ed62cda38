# =============================================================================
# commit.sby: frame counter and shadow commit, unbounded by abc pdr
# =============================================================================
# Frame counter and commit unit at S = 4 (512 blocks a frame, the whole
# position range) and S = 16 (128 blocks, so the frame wraps inside it).
# Unbounded: abc pdr proves every assertion for all reachable states. The
# cover tasks reach every cover of the bench by bounded model checking.
# The boundary and the commit registered a clock ahead (ahead_a) are proved
# alone by k-induction in the ahead tasks and assumed by abc pdr in the
# others, which without that lemma did not finish within 200 s.

[tasks]
s4: pdr
s16: pdr
s4_ahead: s4 ahead
s16_ahead: s16 ahead
s4_cover: s4 cover
s16_cover: s16 cover

[options]
~cover: mode prove
ahead: depth 2
cover: mode cover
cover: depth 8

[engines]
pdr: abc pdr
ahead: smtbmc yices
cover: smtbmc yices

[script]
s4: read_slang -DFORMAL -G S=4 --top wsc_fv_commit wsc_pkg.sv wsc_commit.sv wsc_commit_checker.sv wsc_fv_commit.sv
s16: read_slang -DFORMAL -G S=16 --top wsc_fv_commit wsc_pkg.sv wsc_commit.sv wsc_commit_checker.sv wsc_fv_commit.sv
prep -top wsc_fv_commit
memory_map
opt -fast
pdr: chformal -assert -assert2assume c:*.ahead_a
ahead: chformal -assert -remove c:* c:*.ahead_a %d

[files]
../../rtl/include/wsc_assert.svh
../../rtl/pkg/wsc_pkg.sv
../../rtl/ctrl/wsc_commit.sv
wsc_commit_checker.sv
wsc_fv_commit.sv

# =============================================================================
# commit.sby: frame counter and shadow commit, unbounded by abc pdr
# =============================================================================
# Frame counter and commit unit at S = 4 (512 blocks a frame, the whole
# position range) and S = 16 (128 blocks, so the frame wraps inside it).
# Unbounded: abc pdr proves every assertion for all reachable states. The
# cover tasks reach every cover of the bench by bounded model checking.

[tasks]
s4
s16
s4_cover: s4 cover
s16_cover: s16 cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 8

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
s4: read_slang -DFORMAL -G S=4 --top wsc_fv_commit wsc_pkg.sv wsc_commit.sv wsc_commit_checker.sv wsc_fv_commit.sv
s16: read_slang -DFORMAL -G S=16 --top wsc_fv_commit wsc_pkg.sv wsc_commit.sv wsc_commit_checker.sv wsc_fv_commit.sv
prep -top wsc_fv_commit
memory_map
opt -fast

[files]
../../rtl/include/wsc_assert.svh
../../rtl/pkg/wsc_pkg.sv
../../rtl/ctrl/wsc_commit.sv
wsc_commit_checker.sv
wsc_fv_commit.sv

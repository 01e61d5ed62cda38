# =============================================================================
# apb.sby: APB4 slave and register file
# =============================================================================
# Decode, error, read data and write effects of the registers at
# S = 4 and T = 3, with every status input free. Unbounded: k-induction by
# smtbmc with yices, which closes at depth 2. The task cover reaches every
# cover of the bench by bounded model checking.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 6

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top wsc_fv_apb wsc_pkg.sv wsc_apb_regs.sv wsc_apb_checker.sv wsc_fv_apb.sv
prep -top wsc_fv_apb
memory_map
opt -fast

[files]
../../rtl/include/wsc_assert.svh
../../rtl/pkg/wsc_pkg.sv
../../rtl/ctrl/wsc_apb_regs.sv
wsc_apb_checker.sv
wsc_fv_apb.sv

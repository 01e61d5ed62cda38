+incdir+rtl/include
rtl/pkg/wsc_pkg.sv
rtl/pkg/wsc_arith_pkg.sv
rtl/adapt/wsc_dpc_pkg.sv
rtl/adapt/wsc_dpc_tables_pkg.sv
rtl/acq/wsc_fls_grid.sv
rtl/acq/wsc_fls_argmin.sv
rtl/acq/wsc_false_lock.sv

+incdir+rtl/include
rtl/pkg/wsc_pkg.sv
rtl/pkg/wsc_arith_pkg.sv
rtl/pkg/wsc_sine_tables_pkg.sv
rtl/adapt/wsc_adapt_pkg.sv
rtl/adapt/wsc_dpc_pkg.sv
rtl/adapt/wsc_dpc_tables_pkg.sv
rtl/adapt/wsc_grad_delay.sv
rtl/adapt/wsc_grad_product.sv
rtl/adapt/wsc_grad_rotate.sv
rtl/adapt/wsc_grad_dpc.sv
rtl/adapt/wsc_grad_leak.sv
rtl/adapt/wsc_grad_increment.sv
rtl/adapt/wsc_grad_accum.sv
rtl/adapt/wsc_gradient.sv
rtl/adapt/wsc_dpc_cordic.sv
rtl/adapt/wsc_dpc_select.sv
rtl/adapt/wsc_blind_error.sv

+incdir+rtl/include
rtl/pkg/wsc_pkg.sv
rtl/pkg/wsc_arith_pkg.sv
rtl/carrier/wsc_carrier_tables_pkg.sv
rtl/carrier/wsc_bps_select.sv
rtl/carrier/wsc_bps_rotate.sv
rtl/carrier/wsc_bps_distance.sv
rtl/carrier/wsc_bps_group_sum.sv
rtl/carrier/wsc_bps_short.sv
rtl/carrier/wsc_bps_window.sv
rtl/carrier/wsc_bps_argmin.sv
rtl/carrier/wsc_bps_unwrap.sv
rtl/carrier/wsc_carrier_rotate.sv
rtl/carrier/wsc_carrier.sv

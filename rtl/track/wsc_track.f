+incdir+rtl/include
rtl/pkg/wsc_pkg.sv
rtl/pkg/wsc_arith_pkg.sv
rtl/track/wsc_track_tables_pkg.sv
rtl/track/wsc_dd_error.sv
rtl/track/wsc_freq_fourth.sv
rtl/track/wsc_freq_angle.sv
rtl/track/wsc_freq_est.sv

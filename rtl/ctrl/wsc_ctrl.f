+incdir+rtl/include
rtl/pkg/wsc_pkg.sv
rtl/pkg/wsc_arith_pkg.sv
rtl/ctrl/wsc_mon_tables_pkg.sv
rtl/ctrl/wsc_mon_arith_pkg.sv
rtl/ctrl/wsc_apb_regs.sv
rtl/ctrl/wsc_commit.sv
rtl/ctrl/wsc_coef_window.sv
rtl/ctrl/wsc_event_counters.sv
rtl/ctrl/wsc_seq.sv
rtl/ctrl/wsc_coef_ops.sv
rtl/ctrl/wsc_skew_align.sv
rtl/ctrl/wsc_singular.sv
rtl/ctrl/wsc_mon_snr.sv
rtl/ctrl/wsc_mon_taps.sv
rtl/ctrl/wsc_ctrl.sv

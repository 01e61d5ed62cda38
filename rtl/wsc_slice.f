+incdir+rtl/include
rtl/pkg/wsc_pkg.sv
rtl/pkg/wsc_arith_pkg.sv
rtl/pkg/wsc_sine_tables_pkg.sv
rtl/ingress/wsc_ingress_osc.sv
rtl/ingress/wsc_ingress_derot.sv
rtl/ingress/wsc_ingress_csa_tree.sv
rtl/ingress/wsc_agc.sv
rtl/ingress/wsc_los_detect.sv
rtl/ingress/wsc_ingress.sv
rtl/butterfly/wsc_bf_bank.sv
rtl/butterfly/wsc_bf_product.sv
rtl/butterfly/wsc_bf_adder_tree.sv
rtl/butterfly/wsc_butterfly.sv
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
rtl/acq/wsc_fls_grid.sv
rtl/acq/wsc_fls_argmin.sv
rtl/acq/wsc_false_lock.sv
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
rtl/track/wsc_track_tables_pkg.sv
rtl/track/wsc_dd_error.sv
rtl/track/wsc_freq_fourth.sv
rtl/track/wsc_freq_angle.sv
rtl/track/wsc_freq_est.sv
rtl/pilot/wsc_pilot_table_pkg.sv
rtl/pilot/wsc_pilot_pkg.sv
rtl/pilot/wsc_pilot_hunt.sv
rtl/pilot/wsc_pilot_step.sv
rtl/pilot/wsc_pilot_check.sv
rtl/pilot/wsc_pilot.sv
rtl/demap/wsc_demap_dim.sv
rtl/demap/wsc_demap.sv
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
rtl/wsc_slice.sv

+incdir+rtl/include
rtl/pkg/wsc_pkg.sv
rtl/pkg/wsc_arith_pkg.sv
rtl/pilot/wsc_pilot_table_pkg.sv
rtl/pilot/wsc_pilot_pkg.sv
rtl/pilot/wsc_pilot_hunt.sv
rtl/pilot/wsc_pilot_step.sv
rtl/pilot/wsc_pilot_check.sv
rtl/pilot/wsc_pilot.sv

+incdir+rtl/include
+incdir+dv/unit/adapt
+incdir+dv/common
dv/common/wsc_tb_util_pkg.sv
dv/unit/adapt/wsc_tb_adapt_pkg.sv
dv/unit/adapt/tb_adapt.sv
dv/formal/wsc_coef_arb_checker.sv
dv/formal/wsc_accum_sat_checker.sv
dv/formal/wsc_rotate_sat_checker.sv
dv/formal/wsc_increment_sat_checker.sv
dv/formal/wsc_adapt_bind.sv

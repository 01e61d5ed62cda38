+incdir+rtl/include
+incdir+dv/unit/pilot
+incdir+dv/common
dv/common/wsc_tb_util_pkg.sv
dv/unit/pilot/wsc_tb_pilot_pkg.sv
dv/unit/pilot/tb_pilot.sv

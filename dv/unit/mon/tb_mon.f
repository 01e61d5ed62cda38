+incdir+rtl/include
+incdir+dv/common
dv/common/wsc_tb_util_pkg.sv
dv/unit/mon/tb_mon.sv

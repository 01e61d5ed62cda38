+incdir+rtl/include
+incdir+dv/unit/adapt
+incdir+dv/common
dv/common/wsc_tb_util_pkg.sv
dv/unit/adapt/wsc_tb_adapt_pkg.sv
dv/unit/adapt/tb_adapt.sv

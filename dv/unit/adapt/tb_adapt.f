+incdir+rtl/include
+incdir+dv/unit/adapt
dv/unit/adapt/wsc_tb_adapt_pkg.sv
dv/unit/adapt/tb_adapt.sv

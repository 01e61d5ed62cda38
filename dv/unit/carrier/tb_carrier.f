+incdir+rtl/include
+incdir+dv/unit/carrier
dv/unit/carrier/wsc_tb_carrier_pkg.sv
dv/unit/carrier/tb_carrier.sv

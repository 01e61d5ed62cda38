+incdir+rtl/include
+incdir+dv/unit/carrier
+incdir+dv/common
dv/common/wsc_tb_util_pkg.sv
dv/unit/carrier/wsc_tb_carrier_pkg.sv
dv/unit/carrier/tb_carrier.sv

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

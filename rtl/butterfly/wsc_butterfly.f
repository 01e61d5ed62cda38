+incdir+rtl/include
rtl/pkg/wsc_pkg.sv
rtl/pkg/wsc_arith_pkg.sv
rtl/butterfly/wsc_bf_bank.sv
rtl/butterfly/wsc_bf_product.sv
rtl/butterfly/wsc_bf_adder_tree.sv
rtl/butterfly/wsc_butterfly.sv

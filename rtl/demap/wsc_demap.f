+incdir+rtl/include
rtl/pkg/wsc_pkg.sv
rtl/pkg/wsc_arith_pkg.sv
rtl/demap/wsc_demap_dim.sv
rtl/demap/wsc_demap.sv

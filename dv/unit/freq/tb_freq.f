+incdir+rtl/include
+incdir+dv/unit/freq
+incdir+dv/common
dv/common/wsc_tb_util_pkg.sv
dv/unit/freq/wsc_tb_freq_pkg.sv
dv/unit/freq/tb_freq.sv

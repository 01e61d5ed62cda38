+incdir+dv/tb
dv/common/wsc_tb_util_pkg.sv
dv/tb/wsc_tb_pkg.sv
dv/tb/wsc_tb_apb_if.sv
dv/tb/wsc_tb_apb_pkg.sv
dv/tb/wsc_tb_source.sv
dv/tb/wsc_tb_scoreboard.sv
dv/tb/wsc_tb_blocks.sv
dv/tb/tb_top.sv

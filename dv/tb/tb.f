+incdir+dv/tb
dv/common/wsc_tb_util_pkg.sv
dv/tb/wsc_tb_pkg.sv
dv/tb/wsc_tb_apb_if.sv
dv/tb/wsc_tb_apb_pkg.sv
dv/tb/wsc_tb_source.sv
dv/tb/wsc_tb_scoreboard.sv
dv/tb/wsc_tb_blocks.sv
dv/tb/tb_top.sv
dv/formal/wsc_coef_arb_checker.sv
dv/formal/wsc_coef_request_checker.sv
dv/formal/wsc_commit_checker.sv
dv/formal/wsc_seq_checker.sv
dv/formal/wsc_counter_checker.sv
dv/formal/wsc_apb_checker.sv
dv/formal/wsc_accum_sat_checker.sv
dv/formal/wsc_rotate_sat_checker.sv
dv/formal/wsc_increment_sat_checker.sv
dv/formal/wsc_ctrl_bind.sv
dv/formal/wsc_adapt_bind.sv

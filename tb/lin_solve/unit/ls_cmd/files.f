rtl/lin_solve/lin_solve_pkg.sv
rtl/lin_solve/ls_ctl_if.sv
rtl/lin_solve/ls_cfg_if.sv
rtl/lin_solve/ls_cap_if.sv
rtl/lin_solve/ls_win_if.sv
rtl/lin_solve/ls_word_if.sv
rtl/lin_solve/ls_cmd.sv
tb/lin_solve/chk/ls_stream_chk.sv
tb/lin_solve/chk/ls_cmd_chk.sv
tb/common/tb_unit_pkg.sv
tb/common/tb_clk_rst_if.sv
tb/lin_solve/unit/ls_cmd/tb_ls_cmd.sv

rtl/lin_solve/lin_solve_pkg.sv
rtl/lin_solve/ls_ctl_if.sv
rtl/lin_solve/ls_cfg_if.sv
rtl/lin_solve/ls_cap_if.sv
rtl/lin_solve/ls_sol_if.sv
rtl/lin_solve/ls_word_if.sv
rtl/lin_solve/ls_report.sv
tb/lin_solve/chk/ls_stream_chk.sv
tb/lin_solve/chk/ls_report_chk.sv
tb/common/tb_unit_pkg.sv
tb/common/tb_clk_rst_if.sv
tb/lin_solve/unit/ls_report/tb_ls_report.sv

rtl/lin_solve/lin_solve_pkg.sv
rtl/lin_solve/ls_ctl_if.sv
rtl/lin_solve/ls_cap_if.sv
rtl/lin_solve/ls_win_if.sv
rtl/lin_solve/ls_window.sv
rtl/lin_solve/ls_capture.sv
tb/lin_solve/chk/ls_capture_chk.sv
tb/common/tb_unit_pkg.sv
tb/common/tb_clk_rst_if.sv
tb/lin_solve/unit/ls_capture/tb_ls_capture.sv

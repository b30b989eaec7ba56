rtl/lin_solve/lin_solve_pkg.sv
rtl/lin_solve/ls_ctl_if.sv
rtl/lin_solve/ls_cfg_if.sv
rtl/lin_solve/ls_cap_if.sv
rtl/lin_solve/ls_win_if.sv
rtl/lin_solve/ls_row_if.sv
rtl/lin_solve/ls_sol_if.sv
rtl/lin_solve/ls_word_if.sv
rtl/lin_solve/ls_cmd.sv
rtl/lin_solve/ls_window.sv
rtl/lin_solve/ls_capture.sv
rtl/lin_solve/ls_eqgen.sv
rtl/lin_solve/ls_elim.sv
rtl/lin_solve/ls_report.sv
rtl/lin_solve/lin_solve.sv

rtl/lin_solve/lin_solve_pkg.sv
rtl/lin_solve/ls_ctl_if.sv
rtl/lin_solve/ls_row_if.sv
rtl/lin_solve/ls_sol_if.sv
rtl/lin_solve/ls_elim.sv
tb/lin_solve/chk/ls_stream_chk.sv
tb/lin_solve/chk/ls_elim_chk.sv
tb/lin_solve/unit/ls_elim/tb_ls_elim.sv

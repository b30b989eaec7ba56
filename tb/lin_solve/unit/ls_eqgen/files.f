rtl/lin_solve/lin_solve_pkg.sv
rtl/lin_solve/ls_ctl_if.sv
rtl/lin_solve/ls_cfg_if.sv
rtl/lin_solve/ls_win_if.sv
rtl/lin_solve/ls_row_if.sv
rtl/lin_solve/ls_eqgen.sv
tb/lin_solve/chk/ls_stream_chk.sv
tb/lin_solve/chk/ls_eqgen_chk.sv
tb/lin_solve/unit/ls_eqgen/tb_ls_eqgen.sv

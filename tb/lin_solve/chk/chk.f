tb/lin_solve/chk/ls_stream_chk.sv
tb/lin_solve/chk/ls_cmd_chk.sv
tb/lin_solve/chk/ls_capture_chk.sv
tb/lin_solve/chk/ls_eqgen_chk.sv
tb/lin_solve/chk/ls_elim_chk.sv
tb/lin_solve/chk/ls_report_chk.sv
tb/lin_solve/chk/lin_solve_chk.sv
tb/lin_solve/chk/lin_solve_cover.sv

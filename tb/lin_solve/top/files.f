tb/lin_solve/top/tb_ls_common_pkg.sv
tb/lin_solve/top/tb_ls_block_pkg.sv
tb/lin_solve/top/tb_ls_monitor_pkg.sv
tb/lin_solve/top/tb_ls_host_pkg.sv
tb/lin_solve/top/tb_lin_solve.sv

tb/top/tb_common_pkg.sv
tb/top/tb_twig_seq_if.sv
tb/top/tb_scoreboard_pkg.sv
tb/top/tb_res_order_pkg.sv
tb/top/tb_target_pkg.sv
tb/top/tb_lin_block_pkg.sv
tb/top/tb_lin_recon_pkg.sv
tb/top/tb_res_monitor_pkg.sv
tb/top/tb_irq_check_pkg.sv
tb/top/tb_port_checker_pkg.sv
tb/soak/tb_soak_model_pkg.sv
tb/soak/tb_soak_host_pkg.sv
tb/soak/tb_twig_seq_soak.sv

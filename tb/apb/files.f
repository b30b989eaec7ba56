tb/top/tb_common_pkg.sv
tb/top/tb_target_pkg.sv
tb/apb/tb_apb_if.sv
tb/apb/tb_apb_pkg.sv
tb/apb/apb_protocol_chk.sv
tb/apb/apb_fifo_chk.sv
tb/apb/apb_regs_chk.sv
tb/apb/tb_twig_seq_apb.sv

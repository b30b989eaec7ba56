rtl/twig_seq_pkg.sv
rtl/ctl_bank_if.sv
rtl/ctl_val_if.sv
rtl/ctl_walk_if.sv
rtl/ctl_lin_if.sv
rtl/word_stream_if.sv
rtl/ctl_per_if.sv
rtl/ctl_trace_if.sv
rtl/ctl_irq_if.sv
rtl/irq_evt_if.sv
rtl/cmd_rx.sv
tb/chk/stream_chk.sv
tb/chk/cmd_rx_chk.sv
tb/common/tb_unit_pkg.sv
tb/common/tb_clk_rst_if.sv
tb/unit/cmd_rx/tb_cmd_rx.sv

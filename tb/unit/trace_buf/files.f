rtl/twig_seq_pkg.sv
rtl/ctl_trace_if.sv
rtl/walk_trace_if.sv
rtl/irq_evt_if.sv
rtl/trace_buf.sv
tb/chk/trace_buf_chk.sv
tb/common/tb_unit_pkg.sv
tb/common/tb_clk_rst_if.sv
tb/unit/trace_buf/tb_trace_buf.sv

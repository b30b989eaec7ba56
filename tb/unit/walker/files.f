rtl/twig_seq_pkg.sv
rtl/ctl_walk_if.sv
rtl/walk_bank_if.sv
rtl/word_stream_if.sv
rtl/walk_per_if.sv
rtl/walk_trace_if.sv
rtl/irq_evt_if.sv
rtl/walker.sv
tb/chk/stream_chk.sv
tb/chk/walker_chk.sv
tb/common/tb_unit_pkg.sv
tb/common/tb_clk_rst_if.sv
tb/unit/walker/tb_walker.sv

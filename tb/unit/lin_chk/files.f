rtl/twig_seq_pkg.sv
rtl/ctl_lin_if.sv
rtl/word_stream_if.sv
rtl/lin_chk.sv
tb/chk/stream_chk.sv
tb/chk/lin_chk_chk.sv
tb/common/tb_unit_pkg.sv
tb/common/tb_clk_rst_if.sv
tb/unit/lin_chk/tb_lin_chk.sv

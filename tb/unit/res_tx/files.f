rtl/twig_seq_pkg.sv
rtl/word_stream_if.sv
rtl/res_tx.sv
tb/chk/stream_chk.sv
tb/chk/res_tx_chk.sv
tb/common/tb_unit_pkg.sv
tb/common/tb_clk_rst_if.sv
tb/unit/res_tx/tb_res_tx.sv

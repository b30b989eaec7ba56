rtl/twig_seq_pkg.sv
rtl/ctl_bank_if.sv
rtl/walk_bank_if.sv
rtl/val_bank_if.sv
rtl/tree_bank.sv
tb/chk/stream_chk.sv
tb/chk/tree_bank_chk.sv
tb/common/tb_unit_pkg.sv
tb/common/tb_clk_rst_if.sv
tb/unit/tree_bank/tb_tree_bank.sv

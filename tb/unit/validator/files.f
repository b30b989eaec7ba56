rtl/twig_seq_pkg.sv
rtl/ctl_val_if.sv
rtl/val_bank_if.sv
rtl/validator.sv
tb/chk/stream_chk.sv
tb/chk/validator_chk.sv
tb/common/tb_unit_pkg.sv
tb/common/tb_clk_rst_if.sv
tb/unit/validator/tb_validator.sv

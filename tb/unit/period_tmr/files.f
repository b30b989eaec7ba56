rtl/twig_seq_pkg.sv
rtl/ctl_per_if.sv
rtl/walk_per_if.sv
rtl/irq_evt_if.sv
rtl/period_tmr.sv
tb/chk/period_tmr_chk.sv
tb/common/tb_unit_pkg.sv
tb/common/tb_clk_rst_if.sv
tb/unit/period_tmr/tb_period_tmr.sv

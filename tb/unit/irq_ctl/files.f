rtl/twig_seq_pkg.sv
rtl/ctl_irq_if.sv
rtl/irq_evt_if.sv
rtl/irq_ctl.sv
tb/chk/irq_ctl_chk.sv
tb/common/tb_unit_pkg.sv
tb/common/tb_clk_rst_if.sv
tb/unit/irq_ctl/tb_irq_ctl.sv

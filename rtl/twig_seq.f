rtl/twig_seq_pkg.sv
rtl/ctl_bank_if.sv
rtl/walk_bank_if.sv
rtl/val_bank_if.sv
rtl/ctl_val_if.sv
rtl/ctl_walk_if.sv
rtl/ctl_lin_if.sv
rtl/word_stream_if.sv
rtl/walk_per_if.sv
rtl/ctl_per_if.sv
rtl/walk_trace_if.sv
rtl/ctl_trace_if.sv
rtl/ctl_irq_if.sv
rtl/irq_evt_if.sv
rtl/cmd_rx.sv
rtl/tree_bank.sv
rtl/validator.sv
rtl/walker.sv
rtl/lin_chk.sv
rtl/res_tx.sv
rtl/period_tmr.sv
rtl/trace_buf.sv
rtl/irq_ctl.sv
rtl/twig_seq.sv

[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL twig_seq_pkg.sv ctl_bank_if.sv ctl_val_if.sv ctl_walk_if.sv ctl_lin_if.sv ctl_per_if.sv ctl_trace_if.sv ctl_irq_if.sv irq_evt_if.sv word_stream_if.sv cmd_rx.sv cmd_rx_props.sv cmd_rx_fv.sv --top cmd_rx_fv
prep -top cmd_rx_fv

[files]
rtl/twig_seq_pkg.sv
rtl/ctl_bank_if.sv
rtl/ctl_val_if.sv
rtl/ctl_walk_if.sv
rtl/ctl_lin_if.sv
rtl/ctl_per_if.sv
rtl/ctl_trace_if.sv
rtl/ctl_irq_if.sv
rtl/irq_evt_if.sv
rtl/word_stream_if.sv
rtl/cmd_rx.sv
formal/cmd_rx_props.sv
formal/cmd_rx_fv.sv

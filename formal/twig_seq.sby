[tasks]
prove

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL twig_seq_pkg.sv ctl_bank_if.sv walk_bank_if.sv val_bank_if.sv ctl_val_if.sv ctl_walk_if.sv ctl_lin_if.sv word_stream_if.sv walk_per_if.sv ctl_per_if.sv walk_trace_if.sv ctl_trace_if.sv ctl_irq_if.sv irq_evt_if.sv cmd_rx.sv tree_bank.sv validator.sv walker.sv lin_chk.sv res_tx.sv period_tmr.sv trace_buf.sv irq_ctl.sv twig_seq.sv twig_seq_props.sv twig_seq_fv.sv --top twig_seq_fv
prep -top twig_seq_fv

[files]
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
formal/twig_seq_props.sv
formal/twig_seq_fv.sv

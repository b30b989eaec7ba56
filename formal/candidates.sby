[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -G NODES=4 -G TIMEOUT_CYC=4 -G RUN_W=2 twig_seq_pkg.sv ctl_walk_if.sv walk_bank_if.sv word_stream_if.sv walk_per_if.sv walk_trace_if.sv irq_evt_if.sv walker.sv candidates_fv.sv walker_fv.sv --top walker_fv
prep -top walker_fv

[files]
rtl/twig_seq_pkg.sv
rtl/ctl_walk_if.sv
rtl/walk_bank_if.sv
rtl/word_stream_if.sv
rtl/walk_per_if.sv
rtl/walk_trace_if.sv
rtl/irq_evt_if.sv
rtl/walker.sv
formal/candidates_fv.sv
formal/walker_fv.sv

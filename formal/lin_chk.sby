[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang twig_seq_pkg.sv ctl_lin_if.sv word_stream_if.sv lin_chk.sv lin_chk_props.sv lin_chk_fv.sv --top lin_chk_fv
prep -top lin_chk_fv

[files]
rtl/twig_seq_pkg.sv
rtl/ctl_lin_if.sv
rtl/word_stream_if.sv
rtl/lin_chk.sv
formal/lin_chk_props.sv
formal/lin_chk_fv.sv

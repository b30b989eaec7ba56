[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL twig_seq_pkg.sv word_stream_if.sv res_tx.sv res_tx_fv.sv --top res_tx_fv
prep -top res_tx_fv

[files]
rtl/twig_seq_pkg.sv
rtl/word_stream_if.sv
rtl/res_tx.sv
formal/res_tx_fv.sv

[tasks]
prove

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL twig_seq_pkg.sv ctl_bank_if.sv walk_bank_if.sv val_bank_if.sv tree_bank.sv tree_bank_props.sv tree_bank_fv.sv --top tree_bank_fv
prep -top tree_bank_fv

[files]
rtl/twig_seq_pkg.sv
rtl/ctl_bank_if.sv
rtl/walk_bank_if.sv
rtl/val_bank_if.sv
rtl/tree_bank.sv
formal/tree_bank_props.sv
formal/tree_bank_fv.sv

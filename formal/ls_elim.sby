# ls_elim: reduced row-echelon form of the pivots, rank = number of pivots, every reduced row 0 in
# the pivot columns, for any row stream. Proved at the default N = 8 by abc pdr and at the widest
# N = 16 by k-induction at depth 2: there abc pdr had not decided the rank property after ten
# minutes, while the properties together are inductive (a reduced row leads in a free column).
[tasks]
defaults
widest

[options]
mode prove
widest: depth 2

[engines]
defaults: abc pdr
widest: smtbmc yices

[script]
defaults: read_slang -D FORMAL lin_solve_pkg.sv ls_ctl_if.sv ls_row_if.sv ls_sol_if.sv ls_elim.sv ls_elim_props.sv ls_elim_fv.sv --top ls_elim_fv
widest: read_slang -D FORMAL -G N=16 lin_solve_pkg.sv ls_ctl_if.sv ls_row_if.sv ls_sol_if.sv ls_elim.sv ls_elim_props.sv ls_elim_fv.sv --top ls_elim_fv
prep -top ls_elim_fv

[files]
rtl/lin_solve/lin_solve_pkg.sv
rtl/lin_solve/ls_ctl_if.sv
rtl/lin_solve/ls_row_if.sv
rtl/lin_solve/ls_sol_if.sv
rtl/lin_solve/ls_elim.sv
formal/ls_elim_props.sv
formal/ls_elim_fv.sv

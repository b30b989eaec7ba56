# ls_report: the HEADER before the state words, each group back to back and in order, and no
# word dropped, duplicated or changed under back-pressure on res, for any reply stream and any
# solve and capture results given one operation at a time. Proved at N = 8 and at N = 16.
[tasks]
defaults
widest

[options]
mode prove

[engines]
abc pdr

[script]
defaults: read_slang -D FORMAL lin_solve_pkg.sv ls_ctl_if.sv ls_cfg_if.sv ls_cap_if.sv ls_sol_if.sv ls_word_if.sv ls_report.sv ls_report_props.sv ls_report_fv.sv --top ls_report_fv
widest: read_slang -D FORMAL -G N=16 lin_solve_pkg.sv ls_ctl_if.sv ls_cfg_if.sv ls_cap_if.sv ls_sol_if.sv ls_word_if.sv ls_report.sv ls_report_props.sv ls_report_fv.sv --top ls_report_fv
prep -top ls_report_fv

[files]
rtl/lin_solve/lin_solve_pkg.sv
rtl/lin_solve/ls_ctl_if.sv
rtl/lin_solve/ls_cfg_if.sv
rtl/lin_solve/ls_cap_if.sv
rtl/lin_solve/ls_sol_if.sv
rtl/lin_solve/ls_word_if.sv
rtl/lin_solve/ls_report.sv
formal/ls_report_props.sv
formal/ls_report_fv.sv

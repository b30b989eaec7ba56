# ls_cmd: every command taken owes one reply word (ERROR, READ or STATUS) or none, as the
# specification decodes it, and gives exactly that; the word is the one owed. Any command stream,
# any back-pressure, the other units free. Proved at the defaults and at the widest parameters.
[tasks]
defaults
widest

[options]
mode prove

[engines]
abc pdr

[script]
defaults: read_slang -D FORMAL lin_solve_pkg.sv ls_ctl_if.sv ls_cfg_if.sv ls_cap_if.sv ls_win_if.sv ls_word_if.sv ls_cmd.sv ls_cmd_props.sv ls_cmd_fv.sv --top ls_cmd_fv
widest: read_slang -D FORMAL -G N=16 -G M=8 -G L=8 -G T_MAX=32 lin_solve_pkg.sv ls_ctl_if.sv ls_cfg_if.sv ls_cap_if.sv ls_win_if.sv ls_word_if.sv ls_cmd.sv ls_cmd_props.sv ls_cmd_fv.sv --top ls_cmd_fv
prep -top ls_cmd_fv

[files]
rtl/lin_solve/lin_solve_pkg.sv
rtl/lin_solve/ls_ctl_if.sv
rtl/lin_solve/ls_cfg_if.sv
rtl/lin_solve/ls_cap_if.sv
rtl/lin_solve/ls_win_if.sv
rtl/lin_solve/ls_word_if.sv
rtl/lin_solve/ls_cmd.sv
formal/ls_cmd_props.sv
formal/ls_cmd_fv.sv

# ls_eqgen as ls_elim and ls_capture see it (formal/eqy/ls_eqgen_seen.sv, the configuration held
# through the solve), without (gold) and with (gate) the fault that drops the column mask of A.
# The walk state, W, q, the masked matrices and the held configuration stay unmatched, so the
# proof follows them sequentially from reset; abc pdr makes the proof unbounded. Read at N=4 M=2
# L=2 T_MAX=4: at the defaults one partition took 8 minutes, and the reason the fault changes no
# row (the rows of W and q at or beyond n stay 0 from solve_start on) does not depend on sizes.
[gold]
read_slang rtl/lin_solve/lin_solve_pkg.sv rtl/lin_solve/ls_ctl_if.sv rtl/lin_solve/ls_cfg_if.sv rtl/lin_solve/ls_win_if.sv rtl/lin_solve/ls_row_if.sv rtl/lin_solve/ls_eqgen.sv formal/eqy/ls_eqgen_seen.sv --top ls_eqgen_seen -G N=4 -G M=2 -G L=2 -G T_MAX=4
prep -top ls_eqgen_seen
flatten
memory_map
opt_clean

[gate]
read_slang rtl/lin_solve/lin_solve_pkg.sv rtl/lin_solve/ls_ctl_if.sv rtl/lin_solve/ls_cfg_if.sv rtl/lin_solve/ls_win_if.sv rtl/lin_solve/ls_row_if.sv @GATE@/ls_eqgen.sv formal/eqy/ls_eqgen_seen.sv --top ls_eqgen_seen -G N=4 -G M=2 -G L=2 -G T_MAX=4
prep -top ls_eqgen_seen
flatten
memory_map
opt_clean

[match *]
gold-nomatch started
gold-nomatch dut.*
gold-nomatch cfg.*
gold-nomatch *_held

[strategy pdr]
use sby
engine abc pdr

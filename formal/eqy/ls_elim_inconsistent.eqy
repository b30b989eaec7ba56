# ls_elim as ls_report sees it (formal/eqy/ls_elim_seen.sv), without (gold) and with (gate) a
# fault on the reset value of inconsistent_q. Its register, the state, done and the seen window's
# flag stay unmatched, so the proof follows them sequentially from reset instead of cutting the
# design there; abc pdr makes the proof unbounded.
[gold]
read_slang rtl/lin_solve/lin_solve_pkg.sv rtl/lin_solve/ls_ctl_if.sv rtl/lin_solve/ls_row_if.sv rtl/lin_solve/ls_sol_if.sv rtl/lin_solve/ls_elim.sv formal/eqy/ls_elim_seen.sv --top ls_elim_seen
prep -top ls_elim_seen
flatten
memory_map
opt_clean

[gate]
read_slang rtl/lin_solve/lin_solve_pkg.sv rtl/lin_solve/ls_ctl_if.sv rtl/lin_solve/ls_row_if.sv rtl/lin_solve/ls_sol_if.sv @GATE@/ls_elim.sv formal/eqy/ls_elim_seen.sv --top ls_elim_seen
prep -top ls_elim_seen
flatten
memory_map
opt_clean

[match *]
gold-nomatch started
gold-nomatch dut.state_q
gold-nomatch dut.done_q
gold-nomatch done
gold-nomatch sol.done
gold-nomatch dut.inconsistent_q
gold-nomatch sol.inconsistent
gold-nomatch ended_q
gold-nomatch end_visible

[strategy pdr]
use sby
engine abc pdr

# twig-seq

twig-seq is an on-chip experiment sequencer in synthesizable SystemVerilog, for bring-up and
in-field checks of control FSMs and GF(2) linear blocks that have no scan access. It drives the
machine under test through a stored, weighted, adaptive experiment tree over valid/ready streams
and reports which state the machine started or ended in, or that it matches no good state. Its
lin_chk unit checks a GF(2) linear block by reconstructing each applied input from the block's
outputs. One clock (target 100 MHz on sky130hd, 50 MHz the floor), one synchronous reset, flat
ports.

The specification is [doc/spec.rst](doc/spec.rst) (version 2.0): block diagram, parameters,
ports, command and result encodings, timing diagrams, error policy, clock and constraints,
invariants and the proved properties. The test plan is [doc/test_plan.rst](doc/test_plan.rst).
The APB front end twig_seq_apb is specified in [doc/twig_seq_apb.rst](doc/twig_seq_apb.rst).

## Release 2.0

twig_seq has nine units (cmd_rx, tree_bank, validator, walker, lin_chk, res_tx, period_tmr,
trace_buf, irq_ctl). Release 1.0's features stay as they were: configuration readback (READ),
even parity on every stored item with BANK_ERROR and the in-field re-check (VALIDATE of the
active bank), the sticky `fail` output with CLEAR_FAIL, the quiet RUN with its SUMMARY, the
lin_chk self-test (LIN_TEST) and the SET_LIN commit that waits for an untaken LIN_MISMATCH.
Release 2.0 adds:

- successor prefetch: in a node's first cycle the walker reads, through 2^Y_W candidate header
  ports of the bank, the header of every node the node's branches name, and registers it with
  its budget decision; the response-accept cycle is then the y port, the alphabet bit, a
  2^Y_W-to-1 select of registered candidates and the state decision, with no bank read (the
  spec's "walker", "Successor prefetch"; header-only candidates, chosen by area);
- checked copies: the symbol weights and the output alphabet are copied with their parity at
  experiment start, checked in every cycle of the experiment and used only from the copies, so
  an upset of the bank after a read no longer reaches the step that uses it;
- failure trace (trace_buf): two NODES-entry buffers, one recording and one kept, with modes
  OFF, FIRST_FAIL, LAST_FAIL and ALL (TRACE_MODE); READ_EXT reads the kept trace's header,
  verdict and each step {node, x, y}, never a trace still being recorded;
- interrupt (irq_ctl): a registered `irq` output, the OR of nine sticky sources under a mask
  (IRQ_MASK, IRQ_CLEAR write-one-to-clear, READ_EXT);
- periodic in-field check (period_tmr): SET_PERIOD and RUN with its periodic bit run a quiet
  RUN every period, start to start; overruns counted, never overlapping RUNs; silent while all
  is OK; ABORT and stop-on-fail; periods done, failed and overruns readable;
- READ_EXT and the extended report word (type 1, sub-type 1), the PERIODIC error reason;
- production constraints (`syn/twig_seq.sdc`) at 100 MHz, with the validator's pass one stage
  longer (done within NODES+4 cycles) and cmd_rx's payload registers off the command checks;
- a second top level, `twig_seq_apb`: an AMBA APB4 completer with command and result FIFOs
  and one merged interrupt in front of the unchanged core (below).

Every 1.0 command, word and cycle figure stays valid unless the spec's 2.0 text changes it
(sub-opcodes 2 to 6 of opcode 0xF are now defined; VALIDATE takes two cycles more).

Release 2.0's functions, the spec's version 2.0 and their tests are in, and CI runs lint,
test, elab, coverage, formal and mutants on them. Its layout closure is not done: the 100 MHz
target was missed after two layout attempts, and the routed 50 MHz layout of the 2.0 RTL misses
hold at the fast corner by 0.006 ns on one output (figures in "What has been run" and the known
issues).

## Repository

| path | contents |
|---|---|
| `rtl/` | twig_seq: package, unit interfaces, nine units, top level `twig_seq`; file list `rtl/twig_seq.f` |
| `rtl/apb/` | twig_seq_apb: the APB4 front end (apb_regs, sync_fifo, fifo_if, package, top level); file list `rtl/twig_seq_apb.f` |
| `rtl/lin_solve/` | the companion block lin_solve, file list `rtl/lin_solve/lin_solve.f` |
| `tb/chk/` | bound checker modules of twig_seq (assertions, one per unit), the test plan's cover points, file list `tb/chk/chk.f` |
| `tb/common/` | shared unit-bench package: clock, reset, cycle watchdog, check helpers |
| `tb/unit/` | unit test benches, one folder per unit |
| `tb/top/` | top-level test bench (host, Mealy target, linear-block model, monitor, scoreboard, res order model) |
| `tb/soak/` | constrained-random command soak of the whole block against a transaction model |
| `tb/gate/` | plain gate-level bench for Icarus and the model script that writes its vectors |
| `tb/apb/` | twig_seq_apb's bench: APB4 requester, protocol and register checkers, register-map model, vectors from the model |
| `tb/lin_solve/` | lin_solve's checkers, unit benches, top-level bench and gate-level bench |
| `tb/mutants.tsv`, `tb/lin_solve/mutants.tsv` | the mutation tables of twig_seq and lin_solve (deliberate test bugs, applied to a copy by `make mutants`) |
| `formal/` | SymbiYosys jobs with their formal checkers and environments (lin_solve's are `ls_<unit>`, twig_seq_apb's `apb_<unit>`); `formal/eqy/` equivalence proofs of the waived mutants |
| `tests/cases/` | hand-written top-level cases |
| `model/` | Python reference model: Mealy machines, weighted successor trees, GF(2) reconstruction rows, the sequencer with the 2.0 trace, interrupt and periodic check, case generators, lin_solve's solver model, pytest |
| `syn/` | timing constraints and OpenROAD-flow-scripts settings for sky130hd, the pre-layout timing script and the layout report reader; `syn/lin_solve/` for lin_solve |
| `doc/` | specifications (`spec.rst`, `twig_seq_apb.rst`, `lin_solve.rst`) and the test plans (`test_plan.rst`, `lin_solve_test_plan.rst`) |

## Build and test

Test command (what CI runs through `.ci/run`):

    make lint test elab coverage formal mutants

- `make lint`: Verilator `--lint-only -Wall` and slang `-Werror` on twig_seq and on
  twig_seq_apb at each parameter set and on lin_solve at both of its sets, and Verible's format
  check of every SystemVerilog file (a file it cannot parse fails the check).
- `make test`: the Python model's pytest suite, then every unit bench, the top-level bench and
  the command soak of twig_seq, twig_seq_apb's bench, and lin_solve's benches, each test on a
  fixed seed, built with
  `--assert --x-initial unique --x-assign unique` and run with `+verilator+rand+reset+2`. It
  ends with one line `N passed, N failed, N skipped, N known failing` and fails if any test
  outside `tests/known_failing.txt` fails or a bench produced no results.
- `make elab`: Yosys reads twig_seq, twig_seq_apb and lin_solve through slang, at every
  parameter set; it fails on a latch, a combinational loop, or an undriven or multiply driven
  net.
- `make coverage`: every twig_seq unit and top-level test again on coverage builds (default
  parameters), merged; `tb/cov_report.py` prints the RTL's line and branch coverage and fails
  under 90 % or when a cover point of [doc/test_plan.rst](doc/test_plan.rst) was not hit.
  `tb/coverage.vlt` holds the exclusions with their reasons (only the benches and checkers).
  lin_solve's unit and top-level tests at its default set run the same way into a database of
  their own, and the report prints lin_solve's line, branch and cover-point figures against
  [doc/lin_solve_test_plan.rst](doc/lin_solve_test_plan.rst) (`tb/lin_solve/coverage.vlt`:
  only the benches and checkers excluded); either block's miss fails the target.
- `make formal`: every SymbiYosys job in `formal/`, twig_seq's, twig_seq_apb's and lin_solve's;
  a job passes
  only on sby's PASS for each of its tasks (an undecided proof, an error or a missing tool
  fails the target).
- `make mutants`: each of the 30 deliberate faults of `tb/mutants.tsv` and the 20 of
  `tb/lin_solve/mutants.tsv` on a copy of the tree against the test the table names for it
  (lin_solve's benches built at the default set), with a summary line per table; a survivor
  without a waiver, a fault that no longer applies, a build error or a time-out fails the
  target. `tb/README.rst` has both tables of results.

Parameter sets: lint, elab and test also run twig_seq at `narrow` (X_W=1 Y_W=1 NODES=2 W_W=1
M=1 L=1 K_MAX=8 TIMEOUT_CYC=2 LABEL_W=1 RUN_W=1) and `wide` (X_W=4 Y_W=4 NODES=32 W_W=8 M=8 L=8
K_MAX=1 TIMEOUT_CYC=65535 LABEL_W=8 RUN_W=8), which with the defaults take every parameter to
both ends of its range; their tests are named `narrow_<bench>/<name>` and `wide_<bench>/<name>`
(`make test_narrow_walker`, ...), and a test that means nothing at a set is listed with its
reason in `tb/set_skips.txt` and reported as skipped.

Random tests in `make test`: at the defaults, every bench's. At narrow, every unit bench's; at
the top level only the cases built from the parameters (`param_trees_*`, `param_lin_*`), as the
other random cases are written for the default widths. At wide, every unit bench's but the
walker's `random_b`, `random_c` and `random_timeouts` (its `random_a`, `random_quiet` and
`random_upsets` run); at the top level `random_trees_1` to `_3`, `param_trees_*` and
`param_lin_*` (`lin_random_*` and `random_release_*` need lin_chk rows of M=4 L=2 K_MAX=4).
res_tx and irq_ctl take no parameters (their default run stands for every set); the soak runs at
the defaults only, twig_seq_apb's `random_traffic_*` at its five sets. Those three wide walker
tests and the wide top-level `timeout_edges` and `quiet_run` are skipped for CI time only (reason
"CI time:"; each TIMEOUT costs 65,535 cycles there): they run only in `make test_wide_long`,
outside CI.

Single benches: `make test_walker`, `make test_top`, `make test_soak` (`SOAK_CYCLES=5000000`
for a long soak), `make ls_test` (lin_solve only), ... ; `make BUILD=<dir> ...` builds
elsewhere. The Python packages (numpy, galois, pytest; `model/requirements.txt`) are installed
into `build/venv` by the Makefile. Tools used: Verilator 5.052, slang, Verible, Yosys with
read_slang, SymbiYosys with yices and abc, Python 3.11 or newer.

Outside CI (the release checks need `FLOW_HOME` and `PDK_ROOT` set, as on the flow machines;
`make test_wide_long` needs neither):

- `make test_wide_long`: the tests `tb/set_skips.txt` skips at the wide set for CI time, on the
  wide builds of `make test`, two benches at a time, each test allowed `LONG_TIMEOUT` seconds
  (7,200 unless set) instead of 900, results in `$(BUILD)/long_results.txt`. It ends with one
  line `N passed, N failed, N known failing` and fails if a test fails or gives no result.
- `make pnr NUM_CORES=4`: the stock OpenROAD flow (`syn/config.mk`, `syn/twig_seq.sdc`) into
  `$(BUILD)/pnr`, then `make pnr_report`; at 10 ns, or at the 20 ns floor with
  `CLOCK_PERIOD_NS=20` in the environment.
- `make pnr_report`: `syn/pnr_report.py` reads a finished run and prints cell count, area,
  utilisation, router DRC violations, slew, capacitance and fanout violations, unrouted nets,
  and, from OpenSTA on the final database with its extracted parasitics at the slow and fast
  corners: the worst setup and hold slack; the clock tree's insertion range (the smallest and
  largest clock arrival over all register clock pins); the worst setup and hold paths from the
  inputs and to the outputs, each also without the credit the tree can give it against the
  virtual I/O clock's early and late latency (read from the SDC: an input's setup path gains
  where the tree's largest insertion exceeds the late figure, an output's where the smallest
  is below the early one; an input's hold path where the smallest is below the early figure,
  an output's where the largest exceeds the late one); for twig_seq the worst y_data path into
  the walker and the worst y_data path overall with its endpoint, setup and hold, and the
  y_data endpoints per unit. The response-accept cone the script takes from the RTL is the
  walker, irq_ctl (VERDICT and BANK_ERROR events), cmd_rx (STATUS's BE bit) and tree_bank (the
  validated flags); a y_data endpoint in another unit is noted. It fails on a missing or
  unparsed report or figure (no y_data path into the walker among them) and on a missed
  target: setup and hold >= 0 at both corners, the y_data paths included, I/O setup and hold
  >= 0 without tree credit, 0 DRC, 0 unrouted.
- `make syn_timing`: twig_seq through the flow to floorplan at the constraints' clock, then
  `syn/report_timing.tcl`: the worst setup slack per corner, the worst path into each unit and
  the whole response-accept path (data pins only, as resets are not yet buffered); it fails on
  a negative slack or an incomplete report.
- `make gatesim`: Icarus runs `tb/gate/tb_gate.sv` on the run's final netlist
  (`GATE_NETLIST=` for another) with the kit's sky130_fd_sc_hd cell models, from X: the
  specification's customer example and the lecture's lin_chk example, every result word and
  lin_chk record against the model's values, every control output known in every cycle out of
  reset. `make gatesim_rtl` runs the same bench on the RTL in Verilator (Icarus does not take
  the units' interface ports).
- `make ls_pnr NUM_CORES=4` and `make ls_pnr_report`: lin_solve at its defaults through the
  flow at 50 MHz (`syn/lin_solve/config.mk`, `syn/lin_solve/lin_solve.sdc`, the same style of
  constraints), read by the same report script.
- `make ls_gatesim`: `tb/lin_solve/gate/tb_ls_gate.sv` in Icarus on ls_pnr's final netlist with
  the kit's cell models, from X (`make ls_gatesim_rtl`: the same bench on the RTL in Verilator).
- `make ls_syn`: lin_solve at its widest parameters through the flow to floorplan at 20 ns and
  at 10 ns, with the pre-route slack of each.
- `formal/eqy/prove.sh <id> <config> <build>`: the eqy proof of a waived mutant.

## What has been run

All on the release 2.0 RTL, on this shared 8-core machine (figures of time are wall clock and
move with the machine's load; figures of cycles do not).

- `.ci/run` on a fresh clone with an empty HOME (`make lint test elab coverage formal
  mutants`): passes in 44 minutes 18 seconds on the eight cores, with a twig_seq layout
  routing on four of them, on the tree before the last documentation commits and the layout
  report's revision (outside CI). Of that,
  `make lint test elab` took about 29 minutes (from the build folder's file times), over its
  ten-minute aim: the wide walker bench alone runs about 17 minutes, one test after another.
  The whole run is over its half-hour aim; see the known issues.
- Earlier on the release RTL, before the checker, bench and constraint changes of this
  revision: the same `.ci/run` held to two cores (`taskset -c 0,1`), as a later machine may
  have only two, passed in 72 minutes 30 seconds, under the 100-minute limit for two cores. It
  was not repeated on two cores for this revision.
- `make lint`: clean at every parameter set for twig_seq, twig_seq_apb and lin_solve.
  `make elab`: no latch, loop, undriven or multiply driven net at any set.
- `make test`: 645 passed, 0 failed, 168 skipped, 0 known failing. That is the model's
  pytest suite (120 tests, counted as one); at the defaults walker 33, tree_bank 13, validator
  13, cmd_rx 36, res_tx 10, lin_chk 20, period_tmr 10, trace_buf 9, irq_ctl 8, 67 top-level
  cases (49 generated by the model, 18 hand-written in `tests/cases/`) and 6 soak seeds of
  400,000 cycles; the narrow and wide sets (the skips in `tb/set_skips.txt`, a reason each);
  twig_seq_apb's 51 at five sets; lin_solve's 130 at two.
- `make test_wide_long` (its two benches at a time, beside two layout runs):
  `5 passed, 0 failed, 0 known failing` in 21 minutes 41 seconds, and again on the final tree
  of this revision (with the walker checker's new RUN-of-n and node-rises assertions). The wide walker's `random_b`
  (1,191,089 cycles, 249 s), `random_c` (667,664 cycles, 155 s) and `random_timeouts` (3,673,428
  cycles, 837 s) and the top-level `timeout_edges` (722,088 cycles, 120 s) and `quiet_run` (432
  result words checked, 6,754,752 cycles, 1,176 s) pass. The top-level bench's limit on a wait
  follows the spec's bounds for what is outstanding (NODES x (TIMEOUT_CYC + 2) + 3 cycles for
  each experiment due, so a drain of a quiet RUN of 255 may take 255 of them), and `quiet_run`
  widens its watchdog by TIMEOUT_CYC + 2 cycles for each of its 103 TIMEOUTs (`+timeouts=103`:
  9,750,311 cycles here, 3,026,574 at the defaults).
- `make coverage`: twig_seq's RTL line coverage 98.4 % (478 of 486 points) and branch
  coverage 99.0 % (622 of 628), target 90 % each; 86 of 86 cover points of the test plan hit.
  The points not reached are named in the test plan (the unreachable `default` arms and the
  validator's reduction of more than four branches, which only the wide set elaborates);
  nothing reachable is excluded. lin_solve: see below.
- `make formal`: twelve jobs, all proved unbounded, in 4 min 50 s: cmd_rx, lin_chk, res_tx,
  walker, candidates, apb_fifo, apb_regs, ls_cmd and ls_report by abc pdr; tree_bank and
  twig_seq by k-induction (smtbmc, yices); ls_elim by both (see lin_solve). The walker job
  proves its local properties at the defaults and the experiment bound and the RUN of n at
  NODES=4, TIMEOUT_CYC=4, RUN_W=2; the candidates job proves that each walker candidate equals
  the bank entry it was read from until its response, at the same reduced parameters (see the
  known issues for what it does not prove). The properties are listed in doc/spec.rst,
  "Invariants"; their concurrent SVA twins run in every simulation.
- `make mutants`: `mutants: twig_seq: 29 of 30 killed, 1 waived (table rows: 30)`, each
  killed by the test its row names. twig_seq's 30 deliberate faults are redrawn over the nine
  units of 2.0 (seed and commands in `tb/mutants.tsv`'s header); m19, the readback default of a lin_chk
  row no READ can name, is waived as equivalent with an eqy proof (`formal/eqy/`).

Figures, printed by the tests named:

- Latency (`make test_top`, case `latency_sweep`, always-ready peers): from the RUN word taken
  to its verdict valid on res, 2L+3 cycles for an experiment that ends at a node it entered
  (L = 1..32), 2L+4 for BUDGET and the other endings with a CHECK cycle (4 at L = 0), 2L+3 for
  the SUMMARY of a one-experiment quiet RUN that ends OK; target 2L+4, worst margin 0, as in
  1.0. The next repeat's x is valid 2 cycles after the previous verdict is taken (`make
  test_walker`, test `repeat`; 3 with a swap pending). The next x is valid in the cycle after
  the response, also when the response comes in the first possible cycle (`make test_walker`,
  test `first_cycle`).
- Periodic check (`make test_top`, cases `periodic_*`): every period's RUN starts exactly P
  cycles after the previous one (P = 80 to 381 in the cases); a delayed RUN after an overrun
  starts in the cycle after the previous RUN ends, as the model's schedule predicts.
- lin_chk (`make test_top`, case `lin_setlin`; `make test_lin_chk`): with samples every cycle
  a mismatch is flagged k cycles after the sample carrying the faulty input, for k = 1..4
  (target k+1); after every SET_LIN commit exactly k-1 records are unchecked.
- Reference model (`make test_model`): Table 1.1 of the lecture "Experiments with automata
  having a weighted input alphabet" (D. V. Speransky, *Lectures on the Theory of Experiments
  with Finite Automata*): homing sequence gamma alpha of weight 15 and diagnostic sequence alpha
  alpha beta of weight 40 are found as the minimum; the synchronizing sequence gamma beta alpha
  beta beta synchronizes S0 = {1,2,3} with weight 27 and is the lightest of the tree's gamma
  branch, as the lecture shows (see the known issues for the true minimum). The lecture "Linear
  automata essentially without information loss": order 2 and rows u1 = y1(0)+y4(1),
  u2 = y2(0)+y2(1) (SET_LIN_ROW masks 0x81 and 0x22) by Gaussian elimination, u(0) = (1,0)
  reconstructed from y(0) = (1,0,0,0), y(1) = 0.

Timing before placement (`make syn_timing`, the flow to floorplan with `syn/twig_seq.sdc`, data
pins only), worst setup slack into each unit's registers at the slow corner:

| unit | 10 ns | 20 ns (`CLOCK_PERIOD_NS=20`) |
|---|---|---|
| walker | +0.394 ns (x_valid) | +6.971 ns |
| tree_bank | +1.535 ns | +8.516 ns |
| validator | +0.729 ns | +10.429 ns |
| cmd_rx | +0.207 ns (cmd_ready) | +7.907 ns |
| lin_chk | +1.721 ns | +9.421 ns |
| res_tx | +2.590 ns | +12.290 ns |
| period_tmr | +1.407 ns | +11.107 ns |
| trace_buf | +1.896 ns | +11.596 ns |
| irq_ctl | +0.228 ns | +7.424 ns |
| whole block, slow / fast corner | +0.207 / +5.624 ns | +6.971 / +13.324 ns |

The table was measured again with the constraints' minimum I/O delays and the virtual clock's
early and late latency (0.7 and 2.1 ns); the figures did not move, as before placement the core
clock carries the same 2.1 ns ideal latency as an input's launch. The response-accept path at
10 ns (`make syn_timing`, "response-accept path"): y_data at 4.118 ns (2.1 ns of virtual clock
latency and 2 ns of input delay), a buffer to eight loads, one mux4 (the 2^Y_W-to-1 select of a
registered candidate and of the alphabet copy's bit), then the gates of the state decision and
of the VERDICT interrupt event into irq_ctl's `irq` register, arriving at 10.016 ns against
11.548 ns required: +1.532 ns. No bank multiplexer is on
it; the 1.0 RTL timed the same way had -2.17 ns on this path, through the child's bank read.
The walker's worst path before placement is its start cycle (node 0's weights to x_valid).

Area, in Yosys cells before technology mapping (`yosys -p "read_slang -f rtl/twig_seq.f --top
twig_seq --keep-hierarchy [-G ...]; synth -top twig_seq; stat"`): walker 1,264 and tree_bank
24,287 at the defaults (the 1.0 RTL, the same way: 931 and 22,007), 4,450 and 121,215 at the
wide set; the whole block 34,486 at the defaults (1.0: 28,324), of which trace_buf 1,963,
period_tmr 417 and irq_ctl 78. The walker and tree_bank growth is the header-only candidates,
their ports and the copies; full-entry candidates would multiply the candidate ports' size by
the entry-to-header ratio (37 to 5 bits at the defaults).

Layout at 100 MHz (outside CI; the flow of `make pnr NUM_CORES=4`, on copies of the tree): two
attempts, neither routed to the end in the time there was. Attempt 1, on an earlier 2.0 RTL
(before the walker's timer and the validator were restructured), was stopped after clock-tree
synthesis with a worst setup slack of -0.238 ns at the slow corner (the walker's timer).
Attempt 2, on the release RTL, reached global routing with a worst setup slack of -0.310 ns
at the slow corner after the flow's repair (42 endpoints below zero, the worst in the walker's
entry cycle: the main port, then the candidate ports, into `cand_over`) and was still in detailed
routing when the figures here were written; `make pnr_report` was not run on it. Both ran on
the constraints of that time (one virtual-clock latency of 1.8 ns, I/O delays with no minimum).

Layout at 50 MHz (`CLOCK_PERIOD_NS=20 make pnr NUM_CORES=4`, outside CI, about 2 hours 10
minutes beside other runs, then `make pnr_report`), on the release RTL with the mended
constraints (minimum I/O delays of 0 ns, the virtual clock's span of 0.7 to 2.1 ns): routed.
A first run with a span of 0.9 to 1.8 ns was stopped in detailed routing when the tree's range
after clock-tree synthesis (1.88 to 2.06 ns slow, 0.77 to 0.84 ns fast) showed it outside that
span; the span was set from it and the run started again.

| figure | slow corner | fast corner |
|---|---|---|
| cells | 25,989 after synthesis, 35,578 standard cells final, 289,388 um^2, 45.8 % utilisation | |
| router DRC violations, unrouted nets | 0, 0 | |
| clock tree (register clock pins) | 1.805 to 1.994 ns | 0.733 to 0.811 ns |
| worst setup slack | +3.138 ns (`cur_node` to `cand_over`) | +11.025 ns |
| setup from inputs / to outputs | +4.282 / +8.352 ns | +11.025 / +13.338 ns |
| y_data into the walker, setup / hold | +6.454 / +0.581 ns | +11.327 / +0.491 ns |
| worst hold slack | +0.150 ns | **-0.006 ns** (`lin_rec_mismatch`, an output) |
| hold from inputs / to outputs | +0.150 / +3.935 ns | +0.315 / **-0.006 ns** |

The tree lies inside the virtual clock's span at both corners, so no I/O figure takes a credit.
The y_data paths end in the walker (73 endpoints), irq_ctl (3), tree_bank (2) and cmd_rx (1);
the worst is into the walker at both corners. The flow fixed hold against the minimum I/O
delays (194 hold buffers after clock-tree synthesis, HOLD_SLACK_MARGIN 0.05 ns), and the
extracted parasitics after detailed routing left one output 0.006 ns short at the fast corner:
`make pnr_report` fails the run on it (known issues). It also shows 20 pins over the slew limit
and 8 over the capacitance limit, which are not sign-off targets here. Gate level: `make
gatesim` on this layout's final netlist passes (Icarus from X, 18 result words and 10 lin_chk
records as the model expects, every control output known in all 295 cycles).

## Second top level: twig_seq_apb

twig_seq_apb (`rtl/apb/twig_seq_apb.sv`, file list `rtl/twig_seq_apb.f`) puts an AMBA APB4
completer with a command FIFO (CMD_DEPTH, default 8) and a result FIFO (RES_DEPTH, default 16)
in front of the unchanged core, on the same clock; the core's x/y streams, lin tap, lin_rec
outputs, busy, fail and lin_alarm are flat ports of the wrapper, and its one registered `irq`
merges the wrapper's own sources with the core's. The register map (offsets, access types,
reset values, fields), the error responses (PSLVERR), the RES read and the timing diagrams are
in [doc/twig_seq_apb.rst](doc/twig_seq_apb.rst). PREADY is always 1; PRDATA and PSLVERR come
from registers; PPROT is ignored.

- `make test` runs its bench (`tb/apb/`, `make test_apb`): an APB4 requester with random idle
  cycles and back-to-back transfers, a bound protocol checker, a model of the register map that
  checks every read, the core's words from the Python model. 11 tests at the defaults and at
  four further sets (narrow and wide core parameters with FIFO depths 2/2 and 64/64, and depths
  2/64 and 64/2 at the default core), 51 passed and 4 skipped (`err_saturate` runs at the
  defaults only: the 16-bit counts do not depend on the parameters): the customer example and
  the lin_chk example through the bus, a quiet RUN drained by interrupt, writes into a full CMD
  FIFO while VALIDATE stalls the core, reads of an empty RES, every register's reset value and
  access type, the threshold interrupt at every level, W1C beside a new event, reset in
  operation, random traffic.
- `make formal`: `apb_fifo` (sync_fifo at depths 2, 3 and 8: no loss, no duplication, order,
  level and flags exact) and `apb_regs` (the completer between two FIFOs: responses only in an
  access cycle, a refused transfer changes nothing, one push per accepted CMD write and one pop
  per accepted RES read; with free bus inputs and with the protocol assumed), by abc pdr.
- `make lint` and `make elab` at the defaults and at the narrow and wide sets.
- Not run for twig_seq_apb: coverage, mutants, layout. PSTRB on reads (ignored by the spec) is
  not driven, as the protocol requires it low; a transfer that breaks the protocol is covered
  only by the `free` formal task.

## Companion block: lin_solve (release 1.0)

lin_solve ([doc/lin_solve.rst](doc/lin_solve.rst)) is its own block, top level `lin_solve`,
usable alone or beside twig_seq on the same linear-block tap: it captures a window of T tap
samples and solves on chip, by Gauss-Jordan elimination, for the initial state s(0) and the
final state s(T) of a GF(2) linear block, bit by bit (UNIQUE or PARTIAL with the mask of
determined bits), or finds the window INCONSISTENT with every state of the good block (a
detected fault, with the first contradicting sample and output). It shares no RTL file with
twig_seq. Parameters N (state bits, 1..16), M (1..8), L (1..8), T_MAX (1..32),
CAPTURE_TIMEOUT.

- `make test` runs lin_solve's unit benches (ls_cmd 10 tests, ls_capture with ls_window 8,
  ls_eqgen 4, ls_elim 6, ls_report 8) and its top-level bench (27) at the defaults (N=8 M=4
  L=2 T_MAX=16) and at N=16 M=8 L=8 T_MAX=32: 63 tests at each set, against the model
  `model/ls_model.py` (galois row reduction of the whole stacked system, checked in pytest
  against exhaustive search over start states and against the lecture example of "Linear
  automata essentially without information loss": rank 2, bits 2 and 4 of s(0) and s(T)
  determined). The unit benches of ls_cmd, ls_capture and ls_report were written from
  doc/lin_solve.rst without reading those units' bodies.
- Figures (`make ls_test`, top-level bench): capture takes T samples in T cycles, none lost or
  duplicated; the SOLVE header is valid T*m+2n+4 cycles after the SOLVE word is taken
  (84 at T=16, m=4, n=8; 292 at T=32, m=8, n=16), against the T*m+2n+8 target.
- `make coverage` (default set): lin_solve's RTL line coverage 100.0 % (274 of 274 points), branch
  coverage 99.6 % (227 of 228), 58 of 58 cover points of
  [doc/lin_solve_test_plan.rst](doc/lin_solve_test_plan.rst) hit; the one branch not reached
  (ls_capture's gap count in the bench's instance with CAPTURE_TIMEOUT = 1, where it cannot
  rise without ending the capture) is named in the test plan; nothing is excluded but the
  benches and checkers.
- `make formal`: `ls_elim` (the pivot rows stay in reduced row-echelon form, the rank counts
  the valid pivots, a reduced row is zero in every pivot column), `ls_cmd` (every command gets
  exactly the one word or none the spec owes it) and `ls_report` (header first, the state words
  in order, none dropped or changed under back-pressure), each at the defaults and at the
  widest set: abc pdr, ls_elim at N=16 by k-induction (abc pdr had not decided its rank
  property after 10 minutes); their SVA twins run in every simulation.
- `make mutants`: lin_solve's own table of 20 deliberate test bugs (`tb/lin_solve/mutants.tsv`,
  drawn with shuf, seed and commands in its header): `mutants: lin_solve: 18 of 20 killed, 2 waived`; ls16 and ls17 are waived as
  equivalent with eqy proofs (`formal/eqy/`, ls17 at reduced parameters, the reason in
  `tb/README.rst`).
- Layout (outside CI, `make ls_pnr NUM_CORES=4` then `make ls_pnr_report`) at the defaults and
  50 MHz with the production constraints, their minimum I/O delays and the virtual clock's
  span of 0.4 to 1.2 ns: 4,948 cells after synthesis, 6,437 standard cells in the final layout,
  45,039 um^2, 46.6 % utilisation; every net routed, 0 router DRC violations; no slew,
  capacitance or fanout violation. The tree spans 1.083 to 1.139 ns at the slow corner and 0.440
  to 0.465 ns at the fast one, inside the virtual clock's span, so no I/O figure below takes a
  credit:

  | figure | slow corner | fast corner |
  |---|---|---|
  | worst setup slack | +7.362 ns (cmd_data into ls_cmd) | +12.088 ns |
  | setup, paths to outputs | +11.096 ns | +14.090 ns |
  | worst hold slack | +0.194 ns (an input into the capture window) | +0.049 ns (cmd_ready, an output) |
  | hold, paths from inputs | +0.194 ns | +0.183 ns |
  | hold, paths to outputs | +2.516 ns | +0.049 ns |

  The flow repaired hold against the minimum I/O delays (70 hold buffers after clock-tree
  synthesis); the fast corner's output hold is the margin the flow fixes to (0.05 ns). About 30
  minutes of flow on four cores, beside a twig_seq layout.
- Gate level (`make ls_gatesim` on that layout's final netlist, Icarus from X with the
  sky130_fd_sc_hd models): the lecture example and two random solves (one UNIQUE, one
  INCONSISTENT), 18 result words as the model expects, every control output known in all 644
  cycles out of reset; `make ls_gatesim_rtl` passes the same bench on the RTL. The bench was
  shown to fail on a wrong expected word, on the netlist and on the RTL (on the earlier layout
  of the same RTL).
- Pre-route timing of the widest set (`make ls_syn`, N=16 M=8 L=8 T_MAX=32, to floorplan,
  22,040 cells): at 50 MHz worst setup slack +5.91 ns at the slow corner and +12.48 ns at the
  fast one; at 100 MHz +0.05 ns and +5.21 ns, the worst path at both clocks from cmd_data into
  ls_cmd's matrix rows; ls_elim's one-cycle reduce-and-insert has +10.86 ns at 50 MHz and
  +1.16 ns at 100 MHz, so it is not pipelined.

## Known issues

- CI time: `make lint test elab` takes about 29 minutes here against its ten-minute aim, and
  the whole `.ci/run` 44 minutes on eight cores (72.5 on two for the earlier revision, within
  the 100-minute limit; not measured on two cores for this one) against its half-hour aim. The longest leg is the wide walker bench (about 17 minutes, its
  tests one after another); twig_seq_apb's bench, the new units' benches, lin_solve's unit
  benches and both mutation tables grew the rest.
- 100 MHz: missed after two layout attempts (above): the best figure is -0.238 ns after
  clock-tree synthesis (attempt 1, an earlier RTL) and -0.310 ns after global routing on the
  release RTL, the walker's entry-cycle chain from `cur_node` through the main port and a
  candidate port to `cand_over`. Before placement the same path meets 10 ns. A remedy in the
  RTL would register the per-symbol over-budget vector in the entry cycle and select it with
  the candidate's symbol in the accept cycle (a small select after the candidate select, no
  compare), taking one bank read out of the entry cycle. Both attempts ran on the earlier
  constraints; a third on the mended ones was not run. With the mended constraints the hold
  repair of the inputs against the virtual clock's early 0.7 ns adds delay to every input path
  at the slow corner, which a 100 MHz layout would also have to carry on y_data.
- 50 MHz layout of 2.0 (`make pnr`, `make pnr_report`): hold at the fast corner misses by
  0.006 ns on `lin_rec_mismatch` (an output) after detailed routing; every other figure is met
  (above). The flow's hold repair works to HOLD_SLACK_MARGIN 0.05 ns before routing and the
  routed parasitics took the rest; a larger margin (syn/config.mk) is the likely remedy and has
  not been run. This was the second 50 MHz attempt on the mended constraints (the first was
  stopped to correct the virtual clock's span), so the release is not signed off at its floor.
- The virtual I/O clock has one early/late span for both corners (the flow reads one SDC), so
  each corner is checked against the other's tree as well: an input's hold at the slow corner
  is checked against an SoC clock as early as the fast corner's 0.7 ns, and an output's hold at
  the fast corner against one as late as the slow corner's 2.1 ns. That is pessimistic; per-corner
  figures would need per-corner constraints in the flow.
- The candidates formal job proves that every candidate register equals what the bank held
  for it in its entry cycle until the response (bank upsets modelled as free bank ports), but
  its second property, that a selected candidate whose slot fails parity ends in BANK_ERROR,
  is vacuous there: a bad candidate can only come from an upset of the walker's own register,
  which the job does not model. That property is checked in simulation only (the SVA twin in
  `tb/chk/walker_chk.sv` and the walker bench's `cand_deposit` and the top-level
  `walker_reg_upset_hand` tests, by deposit). The job runs at NODES=4, TIMEOUT_CYC=4, RUN_W=2,
  as the walker job does.
- The walker's bound (every experiment ends within NODES*(TIMEOUT_CYC+2) cycles) and the RUN
  of n offering n verdicts are proved at NODES=4, TIMEOUT_CYC=4, RUN_W=2 only: at the defaults
  abc pdr had not decided the RUN-of-n property after several minutes (1.0). The RUN-of-n
  property leaves periodic RUNs out, as an all-OK period sends no word by design. The
  simulations check both at every parameter set (`a_verdict_in_bounded_time`, `a_node_rises`,
  `a_run_offers_n`, `a_quiet_run_counts_n` in `tb/chk/walker_chk.sv`).
- Parity covers what is stored in the banks and what the walker copies from them (candidates,
  weight and alphabet copies, the current node's header). The walker's control state and its
  decision bits (`in_range`, `over`) are not covered, like every other control register. A
  data bit flipped together with its parity bit is not seen (the soak deposits such double
  flips and checks the outcome the stored values give).
- 162 twig_seq tests are skipped at the narrow and wide sets in `make test` (`tb/set_skips.txt`,
  a reason each): most are directed tests written around default widths. Not every random test
  runs at every set ("Parameter sets" above): at wide, the walker's random testing in CI rests on
  `random_a`, `random_quiet` and `random_upsets`, and the timeout-weighted `random_timeouts` with
  `random_b`, `random_c` and the top-level `timeout_edges` and `quiet_run` run only in
  `make test_wide_long`, outside CI. twig_seq_apb's `err_saturate` runs at its default set only
  (4 skips), as its 16-bit counts do not depend on the parameters. Coverage is measured at the
  default set only.
- The soak's stimulus stays out of the windows where the pins leave a cycle-level outcome open
  (listed in `tb/README.rst`, "Command soak"). Of the 2.0 commands its random streams include
  trace modes, irq mask and clear, SET_PERIOD and periodic RUNs with ABORT; they do not include
  stop on fail, periods short enough for an overrun, SET_PERIOD during a check, or READ_EXT of
  the trace, the interrupt or STATE2 (the top-level cases do). In its six seeds it makes no
  all-zero SUMMARY and no period start with a swap pending (the top-level cases
  `periodic_abort_edge`, `periodic_swap_start` and `periodic_swap_pending` do).
- The model's periodic schedule (`model/periodic.py`) has no SET_PERIOD during a check and
  refuses a period start in the cycle a pending start begins, which the spec defines; the
  top-level bench's `periodwait` directive counts periods from the arm's period, so a case that
  changes the period during a check cannot use it (the bench's irq check does follow the new
  period).
- The 2.0 top-level cases of `model/gen_cases_v2.py` written before this revision
  (`periodic_overrun` among them) are generated with the default parameters also at the wide
  set, so there they write 4 of the 16 branches of a node; the cases added since take the set's
  parameters.
- The top-level bench does not read back a trace after a BANK_ERROR made in a response's cycle
  (a candidate parity fault); the walker bench checks that step record on the trace port.
- ls_cmd's `reset_mid` needs a reset during a solve from its random stream; at its seed it
  gets one in 6,000 commands (none in 3,000 once the checkers' added state moved the stream),
  so a change of the bench's random draws can starve it again.
- The lecture's synchronizing example does not hold for its own Table 1.1 as printed: beta beta
  alpha beta beta (weight 9) also synchronizes {1,2,3}, and exhaustive search confirms 9 as the
  minimum. `model/tests/test_trees.py` checks the lecture's sequence and weight 27 and the true
  minimum 9.
- At the default W_W = 4 a weight is at most 15, so the top-level Table 1.1 cases store scaled
  weights: 2, 4, 1 for the homing and diagnostic trees (the lecture's 10, 20, 5 divided by 5,
  which keeps the same sequences) and 1, 2, 15 for the synchronizing tree (the lecture's
  w(gamma) = 20 does not fit), so its verdicts carry weight 22 (lecture's sequence) and 9.
- The top-level bench uses SystemVerilog classes and probes internal streams, so it cannot run
  on the netlist; the plain gate-level bench `tb/gate` plays one case (customer example and the
  lin_chk example) and checks `irq` only at its reset value; READ, quiet RUN, parity, LIN_TEST,
  the trace, the interrupt and the periodic check are not exercised on a netlist.
- Repeated code remains (`duplicates` lists it): the walker and cmd_rx benches have long runs
  of same-shape checks; the formal environments repeat the port lists and interface instances
  of the benches they mirror, and each formal property stands again as its SVA twin, as the two
  tools need two forms; lin_solve's gate-level bench repeats the host and wait tasks of
  twig_seq's; the cover points are one shape each; syn/twig_seq.sdc and
  syn/lin_solve/lin_solve.sdc are the same constraints for two blocks.

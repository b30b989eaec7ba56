// ctl_walk_if: cmd_rx to walker. RUN (count, quiet, periodic) and ABORT strobes, the live budget and the
// fail clear; the walker's busy flag, state, repeat count, stray-response count, fail output and
// bank-error event come back for RUN checks and STATUS.
interface ctl_walk_if #(
    parameter int NODES = 32,
    parameter int W_W   = 4,
    parameter int RUN_W = 8
);
  localparam int SUM_W = $clog2(NODES * (2 ** W_W - 1) + 1);

  logic run_start;  // one-cycle strobe; sent only while busy is low
  logic [RUN_W-1:0] run_count;  // number of experiments, 1 or more
  logic run_quiet;  // with run_start: send only non-OK verdicts and a SUMMARY
  logic run_periodic;  // with run_start: the first RUN of a periodic check (quiet implied)
  logic run_abort;  // one-cycle strobe (ABORT): cancel repeats not yet started
  logic fail_clr;  // one-cycle strobe (CLEAR_FAIL)
  logic [SUM_W-1:0] budget;  // live budget, taken by each experiment at its start
  logic busy;  // a RUN is in progress (registered)
  logic [1:0] state;  // WS_* code for STATUS
  logic [RUN_W-1:0] repeats_left;  // experiments of the RUN not yet started
  logic [6:0] stray_count;  // saturating count of dropped responses
  logic fail;  // the sticky fail output
  logic bank_err_evt;  // one-cycle strobe: a BANK_ERROR verdict was made

  modport ctl(
      output run_start,
      output run_count,
      output run_quiet,
      output run_periodic,
      output run_abort,
      output fail_clr,
      output budget,
      input busy,
      input state,
      input repeats_left,
      input stray_count,
      input fail,
      input bank_err_evt
  );

  modport walker(
      input run_start,
      input run_count,
      input run_quiet,
      input run_periodic,
      input run_abort,
      input fail_clr,
      input budget,
      output busy,
      output state,
      output repeats_left,
      output stray_count,
      output fail,
      output bank_err_evt
  );
endinterface

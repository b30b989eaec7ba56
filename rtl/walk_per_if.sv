// walk_per_if: period_tmr to walker. The periodic check's active level and the start of each
// period's RUN; the walker answers with its RUN-idle level and a strobe at the end of every RUN
// (doc/spec.rst, "walker" periodic RUNs and "period_tmr").
interface walk_per_if #(
    parameter int RUN_W = 8
);
  logic active;  // a periodic check is active (registered)
  logic start;  // one-cycle strobe: start a period's RUN now; sent only while run_idle
  logic [RUN_W-1:0] count;  // experiments of each period's RUN
  logic run_idle;  // no RUN in progress and no word held: a start would begin a RUN now
  logic run_end;  // one-cycle strobe at the edge a RUN ends (also the all-zero SUMMARY)
  logic run_failed;  // with run_end: a verdict of the RUN was not OK
  logic run_cut;  // with run_end: ended before all its experiments (ABORT, cancelled, empty)
  // With run_end: the periodic check ends at this edge (its RUN was cut short, or failed with the
  // stop flag set), so busy can fall with the RUN's last word as it does for any RUN.
  logic ends;

  modport per(
      output active,
      output start,
      output count,
      input run_idle,
      input run_end,
      input run_failed,
      input run_cut,
      output ends
  );

  modport walker(
      input active,
      input start,
      input count,
      output run_idle,
      output run_end,
      output run_failed,
      output run_cut,
      input ends
  );
endinterface

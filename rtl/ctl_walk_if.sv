// ctl_walk_if: cmd_rx to walker. RUN and ABORT strobes and the live budget; the walker's busy
// flag, state, repeat count and stray-response count come back for RUN checks and STATUS.
interface ctl_walk_if #(
    parameter int NODES = 32,
    parameter int W_W   = 4,
    parameter int RUN_W = 8
);
  localparam int SUM_W = $clog2(NODES * (2 ** W_W - 1) + 1);

  logic run_start;  // one-cycle strobe; sent only while busy is low
  logic [RUN_W-1:0] run_count;  // number of experiments, 1 or more
  logic run_abort;  // one-cycle strobe (ABORT): cancel repeats not yet started
  logic [SUM_W-1:0] budget;  // live budget, taken by each experiment at its start
  logic busy;  // a RUN is in progress (registered)
  logic [1:0] state;  // WS_* code for STATUS
  logic [RUN_W-1:0] repeats_left;  // experiments of the RUN not yet started
  logic [7:0] stray_count;  // saturating count of dropped responses

  modport ctl(
      output run_start,
      output run_count,
      output run_abort,
      output budget,
      input busy,
      input state,
      input repeats_left,
      input stray_count
  );

  modport walker(
      input run_start,
      input run_count,
      input run_abort,
      input budget,
      output busy,
      output state,
      output repeats_left,
      output stray_count
  );
endinterface

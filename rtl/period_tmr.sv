// period_tmr: the periodic in-field check. Starts a quiet RUN of n experiments every period,
// start to start, delays a start that finds the previous RUN still going (an overrun) to the
// walker's next idle cycle, and counts periods done, failed and overrun (doc/spec.rst,
// "period_tmr").
module period_tmr
  import twig_seq_pkg::*;
#(
    parameter int RUN_W = 8
) (
    input logic clk,
    input logic rst_n,
    ctl_per_if.per ctl,
    walk_per_if.per walk,
    irq_evt_if.per evt
);

  logic [PER_W-1:0] period_q;
  logic [PER_W-1:0] countdown_q;
  logic active_q;
  logic pending_q;
  logic per_run_q;
  logic stop_q;
  logic [RUN_W-1:0] count_q;
  logic [PER_W-1:0] done_count_q;
  logic [PER_W-1:0] failed_count_q;
  logic [PER_W-1:0] overrun_count_q;

  logic period_start;
  logic check_ends;
  logic launch_ok;
  logic start;
  logic overrun;
  logic per_run_end;
  logic per_run_failed;
  logic active_d;

  // A period starts in the cycle the counter reaches 0, P cycles after the previous start.
  assign period_start = active_q && (countdown_q == '0);

  // The check ends with a RUN of its own that was cut short, or that failed with stop set.
  assign per_run_end = walk.run_end && per_run_q;
  assign per_run_failed = per_run_end && walk.run_failed;
  assign check_ends = per_run_end && (walk.run_cut || (walk.run_failed && stop_q));

  // A RUN may begin only in a cycle the walker is idle and no ABORT comes. A RUN ends only in a
  // cycle the walker is not idle, so a start never shares a cycle with the end of the check.
  assign launch_ok = walk.run_idle && !ctl.abort;
  assign start = active_q && launch_ok && (pending_q || period_start);
  // A period start that cannot begin its RUN at once, or finds one already waiting, is an
  // overrun; at most one start waits.
  assign overrun = period_start && (pending_q || !launch_ok);

  assign active_d = active_q ? !(ctl.abort || check_ends) : ctl.arm;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      period_q <= PERIOD_RESET;
      countdown_q <= '0;
      active_q <= 1'b0;
      pending_q <= 1'b0;
      per_run_q <= 1'b0;
      stop_q <= 1'b0;
      count_q <= '0;
      done_count_q <= '0;
      failed_count_q <= '0;
      overrun_count_q <= '0;
    end else begin
      if (ctl.period_wr) begin
        period_q <= ctl.period;
      end
      active_q <= active_d;
      // The first RUN of a check starts with the arm strobe itself (the walker's run_start).
      if (ctl.arm) begin
        countdown_q <= period_q - PER_W'(1);
        count_q <= ctl.arm_count;
        stop_q <= ctl.arm_stop;
      end else if (period_start) begin
        countdown_q <= period_q - PER_W'(1);
      end else if (active_q) begin
        countdown_q <= countdown_q - PER_W'(1);
      end
      if (!active_d) begin
        pending_q <= 1'b0;
      end else if (overrun) begin
        pending_q <= 1'b1;
      end else if (start) begin
        pending_q <= 1'b0;
      end
      // A start and the end of the RUN before it may share a cycle: the start wins.
      if (ctl.arm || start) begin
        per_run_q <= 1'b1;
      end else if (walk.run_end) begin
        per_run_q <= 1'b0;
      end
      if (per_run_end && (done_count_q != '1)) begin
        done_count_q <= done_count_q + PER_W'(1);
      end
      if (per_run_failed && (failed_count_q != '1)) begin
        failed_count_q <= failed_count_q + PER_W'(1);
      end
      if (overrun && (overrun_count_q != '1)) begin
        overrun_count_q <= overrun_count_q + PER_W'(1);
      end
    end
  end

  assign walk.active = active_q;
  assign walk.start = start;
  assign walk.count = count_q;

  assign ctl.active = active_q;
  assign ctl.pending = pending_q;
  assign ctl.stop = stop_q;
  assign ctl.count = count_q;
  assign ctl.period_q = period_q;
  assign ctl.periods_done = done_count_q;
  assign ctl.periods_failed = failed_count_q;
  assign ctl.overruns = overrun_count_q;

  // RUN_DONE marks every RUN end after which no check is active: a RUN outside a check, or the
  // last RUN (or the all-zero SUMMARY) of one.
  assign evt.period_fail = per_run_failed;
  assign evt.overrun = overrun;
  assign evt.run_done = walk.run_end && !active_d;

endmodule

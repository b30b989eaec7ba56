// period_tmr_chk: bound assertions of period_tmr: a start only while the walker is run_idle and
// no ABORT is seen, so RUNs never overlap; every period start (on a grid the checker keeps from the
// arm and the period register) starts a RUN or counts an overrun; pending only in an active check;
// the counters, the period register and the interrupt strobes move only with their causes.
module period_tmr_chk
  import twig_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic period_wr,
    input logic [PER_W-1:0] period,
    input logic arm,
    input logic abort,
    input logic active,
    input logic pending,
    input logic [PER_W-1:0] period_q,
    input logic [PER_W-1:0] periods_done,
    input logic [PER_W-1:0] periods_failed,
    input logic [PER_W-1:0] overruns,
    input logic start,
    input logic run_idle,
    input logic run_end,
    input logic run_failed,
    input logic period_fail,
    input logic overrun,
    input logic run_done
);
  localparam logic [PER_W-1:0] SAT = '1;

  // Set by a bench for the cycle in which it deposits the counters (test stimulus): their step
  // checks skip the edge that ends that cycle.
  bit counts_deposited = 1'b0;

  // The checker's own period grid: reloaded with P-1 at the arm and at every period start.
  logic [PER_W-1:0] grid_cnt;
  logic period_start;
  logic past_rst_n;
  logic active_q;
  logic arm_q;
  logic abort_q;
  logic run_end_q;
  logic overrun_q;
  logic period_fail_q;
  logic period_wr_q;
  logic [PER_W-1:0] period_in_q;
  logic [PER_W-1:0] period_prev;
  logic [PER_W-1:0] done_prev;
  logic [PER_W-1:0] failed_prev;
  logic [PER_W-1:0] over_prev;

  assign period_start = active && (grid_cnt == '0);

  always_ff @(posedge clk) begin
    if (arm || period_start) grid_cnt <= period_q - 1'b1;
    else grid_cnt <= grid_cnt - 1'b1;
    past_rst_n <= rst_n;
    active_q <= active;
    arm_q <= arm;
    abort_q <= abort;
    run_end_q <= run_end;
    overrun_q <= overrun;
    period_fail_q <= period_fail;
    period_wr_q <= period_wr;
    period_in_q <= period;
    period_prev <= period_q;
    done_prev <= periods_done;
    failed_prev <= periods_failed;
    over_prev <= overruns;
  end

  a_start_only_run_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> run_idle && !abort && active);

  a_pending_only_active :
  assert property (@(posedge clk) disable iff (!rst_n) pending |-> active);

  a_period_start_accounted :
  assert property (@(posedge clk) disable iff (!rst_n) period_start |-> start || overrun);

  a_overrun_only_at_period_start :
  assert property (@(posedge clk) disable iff (!rst_n) overrun |-> period_start);

  a_active_rises_at_arm :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n && active && !active_q |-> arm_q);

  a_active_falls_at_abort_or_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && !active && active_q |-> abort_q || run_end_q);

  a_period_fail_at_failed_end :
  assert property (@(posedge clk) disable iff (!rst_n) period_fail |-> run_end && run_failed);

  a_run_done_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) run_done |-> run_end);

  a_period_register :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n |-> period_q == (period_wr_q ? period_in_q : period_prev));

  a_overruns_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && !counts_deposited |-> overruns == ((overrun_q && over_prev != SAT) ? over_prev + 1'b1 : over_prev));

  a_failed_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && !counts_deposited |-> periods_failed == ((period_fail_q && failed_prev != SAT) ?
                                        failed_prev + 1'b1 : failed_prev));

  a_done_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && !counts_deposited |-> (periods_done == done_prev) ||
                     (run_end_q && done_prev != SAT && periods_done == done_prev + 1'b1));

  a_reset_values :
  assert property (@(posedge clk) disable iff (!rst_n)
      !past_rst_n |-> !active && !pending && (period_q == PERIOD_RESET) && (periods_done == '0) &&
                      (periods_failed == '0) && (overruns == '0));

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {active, pending, start, period_fail, overrun, run_done}
  ));

  c_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) overrun);
  c_pending_start :
  cover property (@(posedge clk) disable iff (!rst_n) start && pending);
  c_abort_at_period_start :
  cover property (@(posedge clk) disable iff (!rst_n) period_start && abort);
endmodule

bind period_tmr period_tmr_chk u_period_tmr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .period_wr(ctl.period_wr),
    .period(ctl.period),
    .arm(ctl.arm),
    .abort(ctl.abort),
    .active(ctl.active),
    .pending(ctl.pending),
    .period_q(ctl.period_q),
    .periods_done(ctl.periods_done),
    .periods_failed(ctl.periods_failed),
    .overruns(ctl.overruns),
    .start(walk.start),
    .run_idle(walk.run_idle),
    .run_end(walk.run_end),
    .run_failed(walk.run_failed),
    .period_fail(evt.period_fail),
    .overrun(evt.overrun),
    .run_done(evt.run_done)
);

// ctl_per_if: cmd_rx to period_tmr. SET_PERIOD, the arm of a periodic check (with the first RUN's
// run_start to the walker) and ABORT; the state and counters come back for READ_EXT.
interface ctl_per_if #(
    parameter int RUN_W = 8
);
  localparam int PER_W = twig_seq_pkg::PER_W;

  logic period_wr;  // one-cycle strobe (SET_PERIOD); the range is checked by cmd_rx
  logic [PER_W-1:0] period;
  logic arm;  // one-cycle strobe: a RUN word with the periodic bit; sent only while inactive
  logic [RUN_W-1:0] arm_count;  // with arm: experiments of each period's RUN
  logic arm_stop;  // with arm: end the check after its first failing period
  // The command's own name; it only clashes with a C++ word in Verilator's generated model,
  // which renames it.
  /* verilator lint_off SYMRSVDWORD */
  logic abort;  // one-cycle strobe (ABORT): end the check now
  /* verilator lint_on SYMRSVDWORD */
  logic active;  // a periodic check is active (registered)
  logic pending;  // a period's start waits for the previous RUN to end
  logic stop;  // the active check ends after its first failing period
  logic [RUN_W-1:0] count;  // experiments of each period's RUN
  logic [PER_W-1:0] period_q;  // the period register
  logic [PER_W-1:0] periods_done;  // saturating counters for READ_EXT
  logic [PER_W-1:0] periods_failed;
  logic [PER_W-1:0] overruns;

  modport ctl(
      output period_wr,
      output period,
      output arm,
      output arm_count,
      output arm_stop,
      output abort,
      input active,
      input pending,
      input stop,
      input count,
      input period_q,
      input periods_done,
      input periods_failed,
      input overruns
  );

  modport per(
      input period_wr,
      input period,
      input arm,
      input arm_count,
      input arm_stop,
      input abort,
      output active,
      output pending,
      output stop,
      output count,
      output period_q,
      output periods_done,
      output periods_failed,
      output overruns
  );
endinterface

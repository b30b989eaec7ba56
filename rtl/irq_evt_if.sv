// irq_evt_if: the interrupt events into irq_ctl, each a one-cycle strobe at the edge its event
// takes effect, driven by the unit that owns it; lin_alarm is the level irq_ctl watches for a rise.
interface irq_evt_if;
  logic verdict_fail;  // walker: a non-OK verdict is made
  logic bank_error;  // cmd_rx: STATUS's BE bit is set (walker BANK_ERROR or VALIDATE parity fail)
  logic error_word;  // cmd_rx: a command is rejected
  logic validate_done;  // cmd_rx: the validator's done
  logic period_fail;  // period_tmr: a period's RUN ended with a non-OK verdict
  logic overrun;  // period_tmr: a period start found the previous RUN going or pending
  logic run_done;  // period_tmr: a RUN ended outside a periodic check, or a check ended
  logic trace_kept;  // trace_buf: a trace was kept
  logic lin_alarm;  // lin_chk's alarm level, driven at the top level

  modport walker(output verdict_fail);

  modport cmd(output bank_error, output error_word, output validate_done);

  modport per(output period_fail, output overrun, output run_done);

  modport trace(output trace_kept);

  modport irq_unit(
      input verdict_fail,
      input bank_error,
      input error_word,
      input validate_done,
      input period_fail,
      input overrun,
      input run_done,
      input trace_kept,
      input lin_alarm
  );
endinterface

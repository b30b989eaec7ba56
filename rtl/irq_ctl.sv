// irq_ctl: the interrupt of twig-seq. Nine sticky status bits set by one-cycle event strobes,
// cleared write-one-to-clear, a mask of the same bits, and the registered level output irq =
// OR(status AND mask) (doc/spec.rst, "irq_ctl"). Everything is masked out of reset.
module irq_ctl
  import twig_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ctl_irq_if.irq_unit ctl,
    irq_evt_if.irq_unit evt
);

  logic [IRQ_N-1:0] status_q;
  logic [IRQ_N-1:0] status_d;
  logic [IRQ_N-1:0] mask_q;
  logic [IRQ_N-1:0] mask_d;
  logic [IRQ_N-1:0] events;
  logic [IRQ_N-1:0] clear_bits;
  logic [IRQ_N-1:0] held;
  logic lin_alarm_q;
  logic irq_q;

  // lin_alarm is a level: its event is the rise, seen against its value one cycle earlier.
  always_comb begin
    events = '0;
    events[IRQ_VERDICT] = evt.verdict_fail;
    events[IRQ_BANK_ERROR] = evt.bank_error;
    events[IRQ_LIN_ALARM] = evt.lin_alarm && !lin_alarm_q;
    events[IRQ_PERIOD_FAIL] = evt.period_fail;
    events[IRQ_OVERRUN] = evt.overrun;
    events[IRQ_TRACE] = evt.trace_kept;
    events[IRQ_ERROR] = evt.error_word;
    events[IRQ_VALIDATE_DONE] = evt.validate_done;
    events[IRQ_RUN_DONE] = evt.run_done;
  end

  // An event at the edge of its clear wins, so no event is lost to a clear it did not see.
  assign clear_bits = ctl.clr ? ctl.clr_bits : '0;
  assign held = status_q & ~clear_bits;
  assign status_d = held | events;
  assign mask_d = ctl.mask_wr ? ctl.mask : mask_q;

  // irq is registered from the next status and mask, so it follows them at the same edge. The
  // events, which come late in the cycle, meet the mask in their own term of the OR.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_q <= '0;
      mask_q <= '0;
      lin_alarm_q <= 1'b0;
      irq_q <= 1'b0;
    end else begin
      status_q <= status_d;
      mask_q <= mask_d;
      lin_alarm_q <= evt.lin_alarm;
      irq_q <= |(held & mask_d) || |(events & mask_d);
    end
  end

  assign ctl.status_q = status_q;
  assign ctl.mask_q = mask_q;
  assign ctl.irq = irq_q;

endmodule

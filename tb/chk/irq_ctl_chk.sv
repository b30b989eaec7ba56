// irq_ctl_chk: bound assertions of irq_ctl: a status bit rises only with its event and falls only
// at a clear naming it with no event at that edge, every event sets its bit, the mask changes only
// at IRQ_MASK, irq equals OR(status AND mask) of the previous edge, and the reset values.
module irq_ctl_chk
  import twig_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic mask_wr,
    input logic [IRQ_N-1:0] mask,
    input logic clr,
    input logic [IRQ_N-1:0] clr_bits,
    input logic [IRQ_N-1:0] strobes,  // the eight strobes in status-bit order, bit 2 unused
    input logic lin_alarm,
    input logic [IRQ_N-1:0] status_q,
    input logic [IRQ_N-1:0] mask_q,
    input logic irq
);
  // The events of a cycle: the strobes and a lin_alarm rise against the cycle before.
  logic lin_alarm_q;
  logic [IRQ_N-1:0] events;
  logic [IRQ_N-1:0] clears;
  logic past_rst_n;
  logic [IRQ_N-1:0] events_q;
  logic [IRQ_N-1:0] clears_q;
  logic [IRQ_N-1:0] status_prev;
  logic [IRQ_N-1:0] mask_next_q;

  always_comb begin
    events = strobes;
    events[IRQ_LIN_ALARM] = lin_alarm && !lin_alarm_q;
    clears = clr ? clr_bits : '0;
  end

  always_ff @(posedge clk) begin
    past_rst_n <= rst_n;
    lin_alarm_q <= rst_n ? lin_alarm : 1'b0;
    events_q <= events;
    clears_q <= clears;
    status_prev <= status_q;
    mask_next_q <= mask_wr ? mask : mask_q;
  end

  a_irq_is_masked_or :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(status_q & mask_q));

  a_status_rises_with_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n |-> ((status_q & ~status_prev & ~events_q) == '0));

  a_status_falls_at_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n |-> ((~status_q & status_prev & ~(clears_q & ~events_q)) == '0));

  a_event_sets_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n |-> ((events_q & ~status_q) == '0));

  a_mask_only_at_write :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n |-> (mask_q == mask_next_q));

  a_reset_values :
  assert property (@(posedge clk) disable iff (!rst_n)
      !past_rst_n |-> (status_q == '0) && (mask_q == '0) && !irq);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({irq, status_q, mask_q}));

  c_clear_kept_by_event :
  cover property (@(posedge clk) disable iff (!rst_n) (clears & events & status_q) != '0);
  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq);
endmodule

bind irq_ctl irq_ctl_chk u_irq_ctl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .mask_wr(ctl.mask_wr),
    .mask(ctl.mask),
    .clr(ctl.clr),
    .clr_bits(ctl.clr_bits),
    .strobes({
      evt.run_done,
      evt.validate_done,
      evt.error_word,
      evt.trace_kept,
      evt.overrun,
      evt.period_fail,
      1'b0,
      evt.bank_error,
      evt.verdict_fail
    }),
    .lin_alarm(evt.lin_alarm),
    .status_q(ctl.status_q),
    .mask_q(ctl.mask_q),
    .irq(ctl.irq)
);

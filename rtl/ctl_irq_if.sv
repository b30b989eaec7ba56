// ctl_irq_if: cmd_rx to irq_ctl. IRQ_MASK and IRQ_CLEAR strobes with their bits; the status, the
// mask and the irq output come back for READ_EXT.
interface ctl_irq_if;
  localparam int IRQ_N = twig_seq_pkg::IRQ_N;

  logic mask_wr;  // one-cycle strobe (IRQ_MASK): replace the mask
  logic [IRQ_N-1:0] mask;
  logic clr;  // one-cycle strobe (IRQ_CLEAR): clear the status bits set in clr_bits
  logic [IRQ_N-1:0] clr_bits;
  logic [IRQ_N-1:0] status_q;
  logic [IRQ_N-1:0] mask_q;
  logic irq;  // the irq output

  modport ctl(
      output mask_wr,
      output mask,
      output clr,
      output clr_bits,
      input status_q,
      input mask_q,
      input irq
  );

  modport irq_unit(
      input mask_wr,
      input mask,
      input clr,
      input clr_bits,
      output status_q,
      output mask_q,
      output irq
  );
endinterface

// twig_seq_apb: twig_seq behind an AMBA APB4 completer with a command FIFO and a result FIFO
// (doc/twig_seq_apb.rst). Flat ports; the core is instanced unchanged. Every output is driven
// from a register, but pready, the constant 1.
module twig_seq_apb
  import twig_seq_apb_pkg::*;
#(
    parameter int X_W = 2,
    parameter int Y_W = 2,
    parameter int NODES = 32,
    parameter int W_W = 4,
    parameter int M = 4,
    parameter int L = 2,
    parameter int K_MAX = 4,
    parameter int TIMEOUT_CYC = 256,
    parameter int LABEL_W = 5,
    parameter int RUN_W = 8,
    parameter int CMD_DEPTH = 8,
    parameter int RES_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_STRB_W-1:0] pstrb,
    input logic [APB_PROT_W-1:0] pprot,
    output logic pready,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pslverr,
    output logic x_valid,
    input logic x_ready,
    output logic [X_W-1:0] x_data,
    input logic y_valid,
    output logic y_ready,
    input logic [Y_W-1:0] y_data,
    input logic lin_valid,
    input logic [L-1:0] lin_u,
    input logic [M-1:0] lin_y,
    output logic lin_rec_valid,
    output logic [L-1:0] lin_rec_u,
    output logic lin_rec_checked,
    output logic lin_rec_mismatch,
    output logic lin_alarm,
    output logic busy,
    output logic fail,
    output logic irq
);

  // Supported ranges of the wrapper's own parameters; twig_seq checks the ones it is passed.
  if (CMD_DEPTH < DEPTH_MIN || CMD_DEPTH > DEPTH_MAX) begin : g_bad_cmd_depth
    $error("twig_seq_apb: CMD_DEPTH=%0d outside 2..64", CMD_DEPTH);
  end
  if (RES_DEPTH < DEPTH_MIN || RES_DEPTH > DEPTH_MAX) begin : g_bad_res_depth
    $error("twig_seq_apb: RES_DEPTH=%0d outside 2..64", RES_DEPTH);
  end

  fifo_if #(
      .WIDTH(APB_DATA_W),
      .DEPTH(CMD_DEPTH)
  ) cmd_q ();

  fifo_if #(
      .WIDTH(APB_DATA_W),
      .DEPTH(RES_DEPTH)
  ) res_q ();

  logic core_irq;

  apb_regs #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .M(M),
      .L(L),
      .K_MAX(K_MAX),
      .TIMEOUT_CYC(TIMEOUT_CYC),
      .LABEL_W(LABEL_W),
      .RUN_W(RUN_W),
      .CMD_DEPTH(CMD_DEPTH),
      .RES_DEPTH(RES_DEPTH)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .cmd_q(cmd_q.producer),
      .res_q(res_q.consumer),
      .core_busy(busy),
      .core_fail(fail),
      .core_lin_alarm(lin_alarm),
      .core_irq(core_irq),
      .irq(irq)
  );

  sync_fifo #(
      .WIDTH(APB_DATA_W),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .q    (cmd_q.fifo)
  );

  sync_fifo #(
      .WIDTH(APB_DATA_W),
      .DEPTH(RES_DEPTH)
  ) u_res_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .q    (res_q.fifo)
  );

  // The core's command and result streams are the FIFOs' far sides.
  twig_seq #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .M(M),
      .L(L),
      .K_MAX(K_MAX),
      .TIMEOUT_CYC(TIMEOUT_CYC),
      .LABEL_W(LABEL_W),
      .RUN_W(RUN_W)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(cmd_q.pop_valid),
      .cmd_ready(cmd_q.pop_ready),
      .cmd_data(cmd_q.pop_data),
      .res_valid(res_q.push_valid),
      .res_ready(res_q.push_ready),
      .res_data(res_q.push_data),
      .x_valid(x_valid),
      .x_ready(x_ready),
      .x_data(x_data),
      .y_valid(y_valid),
      .y_ready(y_ready),
      .y_data(y_data),
      .lin_valid(lin_valid),
      .lin_u(lin_u),
      .lin_y(lin_y),
      .lin_rec_valid(lin_rec_valid),
      .lin_rec_u(lin_rec_u),
      .lin_rec_checked(lin_rec_checked),
      .lin_rec_mismatch(lin_rec_mismatch),
      .lin_alarm(lin_alarm),
      .busy(busy),
      .fail(fail),
      .irq(core_irq)
  );

endmodule

// twig_seq: on-chip experiment sequencer top level. Flat ports (doc/spec.rst, "Ports"); the nine
// units talk through the interfaces instanced here. Every output is driven from a register.
module twig_seq #(
    parameter int X_W = 2,
    parameter int Y_W = 2,
    parameter int NODES = 32,
    parameter int W_W = 4,
    parameter int M = 4,
    parameter int L = 2,
    parameter int K_MAX = 4,
    parameter int TIMEOUT_CYC = 256,
    parameter int LABEL_W = 5,
    parameter int RUN_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic cmd_valid,
    output logic cmd_ready,
    input logic [31:0] cmd_data,
    output logic res_valid,
    input logic res_ready,
    output logic [31:0] res_data,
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

  // Supported parameter ranges: the fixed command and result fields are sized for these.
  if (X_W < 1 || X_W > 4) begin : g_bad_x_w
    $error("twig_seq: X_W=%0d outside 1..4", X_W);
  end
  if (Y_W < 1 || Y_W > 4) begin : g_bad_y_w
    $error("twig_seq: Y_W=%0d outside 1..4", Y_W);
  end
  if (NODES < 2 || NODES > 32) begin : g_bad_nodes
    $error("twig_seq: NODES=%0d outside 2..32", NODES);
  end
  if (W_W < 1 || W_W > 8) begin : g_bad_w_w
    $error("twig_seq: W_W=%0d outside 1..8", W_W);
  end
  if (M < 1 || M > 8) begin : g_bad_m
    $error("twig_seq: M=%0d outside 1..8", M);
  end
  if (L < 1 || L > 8) begin : g_bad_l
    $error("twig_seq: L=%0d outside 1..8", L);
  end
  if (K_MAX < 1 || K_MAX > 8 || M * K_MAX > 24) begin : g_bad_k_max
    $error("twig_seq: K_MAX=%0d outside 1..8 or M*K_MAX above 24", K_MAX);
  end
  if (TIMEOUT_CYC < 2 || TIMEOUT_CYC > 65535) begin : g_bad_timeout
    $error("twig_seq: TIMEOUT_CYC=%0d outside 2..65535", TIMEOUT_CYC);
  end
  if (LABEL_W < 1 || LABEL_W > 8) begin : g_bad_label_w
    $error("twig_seq: LABEL_W=%0d outside 1..8", LABEL_W);
  end
  if (RUN_W < 1 || RUN_W > 8) begin : g_bad_run_w
    $error("twig_seq: RUN_W=%0d outside 1..8", RUN_W);
  end

  ctl_bank_if #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W)
  ) ctl_bank ();

  walk_bank_if #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W)
  ) walk_bank ();

  val_bank_if #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W)
  ) val_bank ();

  ctl_val_if #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W)
  ) ctl_val ();

  ctl_walk_if #(
      .NODES(NODES),
      .W_W  (W_W),
      .RUN_W(RUN_W)
  ) ctl_walk ();

  ctl_lin_if #(
      .M(M),
      .L(L),
      .K_MAX(K_MAX)
  ) ctl_lin ();

  ctl_per_if #(.RUN_W(RUN_W)) ctl_per ();

  walk_per_if #(.RUN_W(RUN_W)) walk_per ();

  ctl_trace_if #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W),
      .RUN_W(RUN_W)
  ) ctl_trace ();

  walk_trace_if #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W),
      .RUN_W(RUN_W)
  ) walk_trace ();

  ctl_irq_if ctl_irq ();
  irq_evt_if irq_evt ();

  word_stream_if cmd_words ();
  word_stream_if walk_words ();
  word_stream_if lin_words ();

  cmd_rx #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .M(M),
      .L(L),
      .K_MAX(K_MAX),
      .LABEL_W(LABEL_W),
      .RUN_W(RUN_W)
  ) u_cmd_rx (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd_data(cmd_data),
      .bank(ctl_bank.ctl),
      .val(ctl_val.ctl),
      .walk(ctl_walk.ctl),
      .lin(ctl_lin.ctl),
      .per(ctl_per.ctl),
      .trace(ctl_trace.ctl),
      .irq(ctl_irq.ctl),
      .evt(irq_evt.cmd),
      .rep(cmd_words.src)
  );

  tree_bank #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W)
  ) u_tree_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl_bank.bank),
      .walk (walk_bank.bank),
      .val  (val_bank.bank)
  );

  validator #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W)
  ) u_validator (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl_val.validator),
      .bank (val_bank.validator)
  );

  walker #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W),
      .RUN_W(RUN_W),
      .TIMEOUT_CYC(TIMEOUT_CYC)
  ) u_walker (
      .clk(clk),
      .rst_n(rst_n),
      .x_valid(x_valid),
      .x_ready(x_ready),
      .x_data(x_data),
      .y_valid(y_valid),
      .y_ready(y_ready),
      .y_data(y_data),
      .busy(busy),
      .fail(fail),
      .ctl(ctl_walk.walker),
      .bank(walk_bank.walker),
      .verdict(walk_words.src),
      .per(walk_per.walker),
      .trace(walk_trace.walker),
      .evt(irq_evt.walker)
  );

  lin_chk #(
      .M(M),
      .L(L),
      .K_MAX(K_MAX)
  ) u_lin_chk (
      .clk(clk),
      .rst_n(rst_n),
      .lin_valid(lin_valid),
      .lin_u(lin_u),
      .lin_y(lin_y),
      .lin_rec_valid(lin_rec_valid),
      .lin_rec_u(lin_rec_u),
      .lin_rec_checked(lin_rec_checked),
      .lin_rec_mismatch(lin_rec_mismatch),
      .lin_alarm(lin_alarm),
      .ctl(ctl_lin.lin),
      .rep(lin_words.src)
  );

  period_tmr #(
      .RUN_W(RUN_W)
  ) u_period_tmr (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl_per.per),
      .walk (walk_per.per),
      .evt  (irq_evt.per)
  );

  trace_buf #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W),
      .RUN_W(RUN_W)
  ) u_trace_buf (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl_trace.trace),
      .walk (walk_trace.trace),
      .evt  (irq_evt.trace)
  );

  // lin_chk's alarm is a level; irq_ctl takes its rise as the LIN_ALARM event.
  assign irq_evt.lin_alarm = lin_alarm;

  irq_ctl u_irq_ctl (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl_irq.irq_unit),
      .evt  (irq_evt.irq_unit)
  );

  // irq comes from irq_ctl's register.
  assign irq = ctl_irq.irq;

  res_tx u_res_tx (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_src(cmd_words.dst),
      .walk_src(walk_words.dst),
      .lin_src(lin_words.dst),
      .res_valid(res_valid),
      .res_ready(res_ready),
      .res_data(res_data)
  );

endmodule

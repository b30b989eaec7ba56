// cmd_rx_fv: formal environment of cmd_rx: any command stream and any res back-pressure; the units
// answer as their interfaces promise (done once per start, rd_ack the cycle after rd_req,
// acknowledges only while requested, the pointer moving only at a swap) and are otherwise free,
// the periodic check's active level included.
module cmd_rx_fv
  import twig_seq_pkg::*;
#(
    parameter int X_W = 2,
    parameter int Y_W = 2,
    parameter int NODES = 32,
    parameter int W_W = 4,
    parameter int M = 4,
    parameter int L = 2,
    parameter int K_MAX = 4,
    parameter int LABEL_W = 5,
    parameter int RUN_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic cmd_valid,
    input logic [CMD_W-1:0] cmd_data,
    input logic rep_ready,
    input logic swap_ack,
    input logic active_bank,
    input logic [1:0] validated,
    input logic val_done,
    input logic val_pass,
    input logic [3:0] val_reason,
    input logic rd_ack,
    input logic walk_busy,
    input logic [1:0] walk_state,
    input logic bank_err_evt,
    input logic walk_fail,
    input logic commit_ack,
    input logic lin_armed,
    input logic lin_alarm,
    input logic per_active
);
  ctl_bank_if #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W)
  ) bank ();
  ctl_val_if #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W)
  ) val ();
  ctl_walk_if #(
      .NODES(NODES),
      .W_W  (W_W),
      .RUN_W(RUN_W)
  ) walk ();
  ctl_lin_if #(
      .M(M),
      .L(L),
      .K_MAX(K_MAX)
  ) lin ();
  word_stream_if rep ();
  ctl_per_if #(.RUN_W(RUN_W)) per ();
  ctl_trace_if #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W),
      .RUN_W(RUN_W)
  ) trace ();
  ctl_irq_if irq ();
  irq_evt_if evt ();
  logic cmd_ready;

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
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd_data(cmd_data),
      .bank(bank.ctl),
      .val(val.ctl),
      .walk(walk.ctl),
      .lin(lin.ctl),
      .per(per.ctl),
      .trace(trace.ctl),
      .irq(irq.ctl),
      .evt(evt.cmd),
      .rep(rep.src)
  );

  // Unit answers: free values within the interface contracts below.
  assign bank.swap_ack = swap_ack;
  assign bank.active_bank = active_bank;
  assign bank.validated = validated;
  assign val.done = val_done;
  assign val.pass = val_pass;
  assign val.bank = active_bank;
  assign val.recheck = 1'b0;
  assign val.reason = val_reason;
  assign val.node = '0;
  assign val.weight = '0;
  assign val.rd_ack = rd_ack;
  assign val.rd_used = 1'b0;
  assign val.rd_sync = 1'b0;
  assign val.rd_node_sym = '0;
  assign val.rd_hdr_perr = 1'b0;
  assign val.rd_kind = '0;
  assign val.rd_value = '0;
  assign val.rd_br_perr = 1'b0;
  assign val.rd_weight = '0;
  assign val.rd_weight_perr = 1'b0;
  assign val.rd_yalpha = '0;
  assign val.rd_yalpha_perr = 1'b0;
  assign walk.busy = walk_busy;
  assign walk.state = walk_state;
  assign walk.repeats_left = '0;
  assign walk.stray_count = '0;
  assign walk.fail = walk_fail;
  assign walk.bank_err_evt = bank_err_evt;
  assign lin.commit_ack = commit_ack;
  assign lin.armed = lin_armed;
  assign lin.alarm = lin_alarm;
  assign lin.mismatch_count = '0;
  assign lin.rd_staged_mask = '0;
  assign lin.rd_active_mask = '0;
  assign lin.order_k = '0;
  assign lin.inj_armed = 1'b0;
  assign lin.inj_pending_bits = '0;
  assign rep.ready = rep_ready;
  assign per.active = per_active;
  assign per.pending = 1'b0;
  assign per.stop = 1'b0;
  assign per.count = '0;
  assign per.period_q = '0;
  assign per.periods_done = '0;
  assign per.periods_failed = '0;
  assign per.overruns = '0;
  assign trace.mode_q = '0;
  assign trace.kept = 1'b0;
  assign trace.frozen = 1'b0;
  assign trace.recording = 1'b0;
  assign trace.seq = '0;
  assign trace.hdr_status = '0;
  assign trace.hdr_leaf = '0;
  assign trace.hdr_weight_sum = '0;
  assign trace.hdr_length = '0;
  assign trace.hdr_index = '0;
  assign trace.entry_valid = 1'b0;
  assign trace.entry_node = '0;
  assign trace.entry_x = '0;
  assign trace.entry_y = '0;
  assign trace.entry_has_y = 1'b0;
  assign irq.status_q = '0;
  assign irq.mask_q = '0;
  assign irq.irq = 1'b0;

  logic started = 1'b0;
  logic val_busy_q;  // a start is out and its done not yet seen
  logic rd_req_q;
  logic active_q;
  logic swap_ack_q;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    rd_req_q <= rst_n && val.rd_req;
    active_q <= active_bank;
    swap_ack_q <= swap_ack;
    val_busy_q <= rst_n && (val.start || (val_busy_q && !val_done));
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (val_done == (val_busy_q && val_done));
    assume (rd_ack == rd_req_q);
    if (swap_ack) begin
      assume (bank.swap_req);
    end
    if (commit_ack) begin
      assume (lin.commit);
    end
    if (started && rst_n && active_bank != active_q) begin
      assume (swap_ack_q);
    end
  end
endmodule

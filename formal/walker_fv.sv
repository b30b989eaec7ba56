// walker_fv: formal environment of the walker: any bank contents (the main and candidate ports are
// free and may change every cycle), any target and res_tx behaviour, the command side held to what
// cmd_rx guarantees (a RUN only while not busy, with a count of at least 1, never together with
// ABORT) and period_tmr to its rules (a start only while run_idle, with a count of at least 1,
// never with a RUN or an ABORT; the periodic flag only with a RUN).
module walker_fv #(
    parameter int X_W = 2,
    parameter int Y_W = 2,
    parameter int NODES = 32,
    parameter int W_W = 4,
    parameter int LABEL_W = 5,
    parameter int RUN_W = 8,
    parameter int TIMEOUT_CYC = 256
) (
    input logic clk,
    input logic rst_n,
    input logic x_ready,
    input logic y_valid,
    input logic [Y_W-1:0] y_data,
    input logic run_start,
    input logic [RUN_W-1:0] run_count,
    input logic run_quiet,
    input logic run_abort,
    input logic fail_clr,
    input logic [$clog2(NODES*(2**W_W-1)+1)-1:0] budget,
    input logic rd_used,
    input logic [X_W-1:0] rd_sym,
    input logic rd_sync,
    input logic rd_hdr_par,
    input logic [2**Y_W-1:0][1:0] rd_kind,
    input logic [2**Y_W-1:0][((($clog2(NODES)) > LABEL_W) ? $clog2(NODES) : LABEL_W)-1:0] rd_value,
    input logic [2**Y_W-1:0] rd_br_par,
    input logic [2**X_W-1:0][W_W-1:0] rd_weight,
    input logic [2**X_W-1:0] rd_weight_par,
    input logic [2**Y_W-1:0] rd_yalpha,
    input logic rd_yalpha_par,
    input logic [2**Y_W-1:0] cand_used,
    input logic [2**Y_W-1:0] cand_sync,
    input logic [2**Y_W-1:0][X_W-1:0] cand_sym,
    input logic [2**Y_W-1:0] cand_hdr_par,
    input logic run_periodic,
    input logic per_active,
    input logic per_start,
    input logic [RUN_W-1:0] per_count,
    input logic active_bank,
    input logic active_validated,
    input logic swap_pending,
    input logic verdict_ready
);
  ctl_walk_if #(
      .NODES(NODES),
      .W_W  (W_W),
      .RUN_W(RUN_W)
  ) ctl ();
  walk_bank_if #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W)
  ) bank ();
  word_stream_if verdict ();
  walk_per_if #(.RUN_W(RUN_W)) per ();
  walk_trace_if #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W),
      .RUN_W(RUN_W)
  ) trace ();
  irq_evt_if evt ();

  logic x_valid;
  logic [X_W-1:0] x_data;
  logic y_ready;
  logic busy;
  logic fail;

  walker #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W),
      .RUN_W(RUN_W),
      .TIMEOUT_CYC(TIMEOUT_CYC)
  ) dut (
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
      .ctl(ctl.walker),
      .bank(bank.walker),
      .verdict(verdict.src),
      .per(per.walker),
      .trace(trace.walker),
      .evt(evt.walker)
  );

  assign ctl.run_start = run_start;
  assign ctl.run_count = run_count;
  assign ctl.run_quiet = run_quiet;
  assign ctl.run_abort = run_abort;
  assign ctl.fail_clr = fail_clr;
  assign ctl.budget = budget;
  assign bank.rd_used = rd_used;
  assign bank.rd_sym = rd_sym;
  assign bank.rd_sync = rd_sync;
  assign bank.rd_hdr_par = rd_hdr_par;
  assign bank.rd_kind = rd_kind;
  assign bank.rd_value = rd_value;
  assign bank.rd_br_par = rd_br_par;
  assign bank.rd_weight = rd_weight;
  assign bank.rd_weight_par = rd_weight_par;
  assign bank.rd_yalpha = rd_yalpha;
  assign bank.rd_yalpha_par = rd_yalpha_par;
  assign bank.cand_used = cand_used;
  assign bank.cand_sync = cand_sync;
  assign bank.cand_sym = cand_sym;
  assign bank.cand_hdr_par = cand_hdr_par;
  assign ctl.run_periodic = run_periodic;
  assign per.active = per_active;
  assign per.start = per_start;
  assign per.count = per_count;
  assign bank.active_bank = active_bank;
  assign bank.active_validated = active_validated;
  assign bank.swap_pending = swap_pending;
  assign verdict.ready = verdict_ready;

  logic started = 1'b0;
  logic run_sent_q;
  logic per_armed_q;  // period_tmr may hold active: armed by a periodic RUN, held while active
  logic abort_q;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    // cmd_rx counts a RUN it sent as busy until the walker's busy rises.
    run_sent_q <= rst_n && (run_start || (run_sent_q && !busy));
    per_armed_q <= rst_n && ((run_start && run_periodic) || (per_armed_q && per_active && !run_abort));
    abort_q <= run_abort;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (run_start) begin
      assume (!busy && !run_sent_q && run_count != '0 && !run_abort);
    end
    if (run_periodic) begin
      assume (run_start);
    end
    if (per_start) begin
      assume (per.run_idle && per_count != '0 && !run_start && !run_abort && per_active);
    end
    if (per_active) begin
      assume (per_armed_q && !abort_q);
    end
  end
endmodule

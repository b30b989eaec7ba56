// walker_props: the formal checker of the walker's termination and bank latch, bound into it for
// SymbiYosys, one clocked expression each; the twins in simulation are in tb/chk/walker_chk.sv.
module walker_props #(
    parameter int NODES = 32,
    parameter int TIMEOUT_CYC = 256,
    parameter int RUN_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic idle,  // between experiments, at the root
    input logic running,  // an experiment in progress: x or y wait, or the CHECK cycle
    input logic ends_in_verdict,  // a verdict (or a quiet RUN's skipped OK or SUMMARY) is next
    input logic [$clog2(NODES)-1:0] cur_node,
    input logic exp_bank,
    input logic rd_bank,
    input logic active_bank,
    input logic active_validated,
    input logic run_start,
    input logic [RUN_W-1:0] run_count,
    input logic run_quiet,
    input logic run_abort,
    input logic run_periodic,
    input logic per_start,
    input logic busy,
    input logic verdict_valid,
    input logic verdict_ready,
    input logic [31:0] verdict_data
);
  // The spec's bound: an experiment applies at most NODES symbols, each within TIMEOUT_CYC
  // cycles, plus the cycles of entering and checking.
  localparam int BOUND = NODES * (TIMEOUT_CYC + 2);
  localparam int AGE_W = $clog2(BOUND + 2);

  logic in_reset_q;
  logic running_q;
  logic idle_q;
  logic exp_bank_q;
  logic active_q;
  logic [$clog2(NODES)-1:0] cur_node_q;
  logic [AGE_W-1:0] age_q;  // cycles of the experiment in progress

  always_ff @(posedge clk) begin
    in_reset_q <= !rst_n;
    running_q <= running;
    idle_q <= idle;
    exp_bank_q <= exp_bank;
    active_q <= active_bank;
    cur_node_q <= cur_node;
    if (!rst_n || !running) begin
      age_q <= '0;
    end else if (age_q != '1) begin
      age_q <= age_q + 1'b1;
    end
  end

  // Every experiment ends within the bound, whatever the bank holds and the peers do. This one
  // is proved at reduced parameters only (formal/walker.sby, task bound).
`ifndef WALKER_FV_LOCAL_ONLY
  a_fv_experiment_bounded :
  assert property (@(posedge clk) !rst_n || (AGE_W'(BOUND) > age_q));
`endif

  // Within an experiment the node index only rises, so at most NODES nodes are visited.
  a_fv_node_rises :
  assert property (@(posedge clk)
      !rst_n || in_reset_q || !running_q || !running || (cur_node >= cur_node_q));

  // An experiment leaves the running states only into its one verdict.
  a_fv_ends_in_verdict :
  assert property (@(posedge clk) !rst_n || in_reset_q || !running_q || running || ends_in_verdict);

  // The bank latched at the start is the one read, and it stays until the walker is idle again.
  a_fv_reads_latched_bank :
  assert property (@(posedge clk) !rst_n || idle || (rd_bank == exp_bank));
  a_fv_latches_active_bank :
  assert property (@(posedge clk)
      !rst_n || in_reset_q || !idle_q || !running || (exp_bank == active_q));
  a_fv_bank_held :
  assert property (@(posedge clk)
      !rst_n || in_reset_q || idle || idle_q || (exp_bank == exp_bank_q));

  // A RUN of n that no ABORT and no lost validation cut short offers n verdict words, or for a
  // quiet RUN a SUMMARY that counts n completed experiments. A periodic RUN is left out: one
  // whose verdicts are all OK and that is not its check's last offers no word by design.
  // Proved at reduced parameters only.
  logic [RUN_W-1:0] run_n_q;
  logic run_quiet_q;
  logic run_cut_q;  // ABORT, or the active bank not validated, during the RUN
  logic [RUN_W:0] words_q;  // verdict words taken in this RUN, SUMMARY excluded
  logic busy_q;
  logic word_taken;
  logic summary_taken;

  assign word_taken = verdict_valid && verdict_ready && (verdict_data[29:27] != 3'd7);
  assign summary_taken = verdict_valid && verdict_ready && (verdict_data[29:27] == 3'd7);

  always_ff @(posedge clk) begin
    busy_q <= busy;
    if (!rst_n) begin
      run_n_q <= '0;
      run_quiet_q <= 1'b0;
      run_cut_q <= 1'b0;
      words_q <= '0;
    end else if (run_start) begin
      run_n_q <= run_count;
      run_quiet_q <= run_quiet;
      run_cut_q <= !active_validated || run_periodic;
      words_q <= '0;
    end else if (per_start) begin
      run_cut_q <= 1'b1;
    end else begin
      if (run_abort || !active_validated) begin
        run_cut_q <= 1'b1;
      end
      if (word_taken) begin
        words_q <= words_q + 1'b1;
      end
    end
  end

`ifndef WALKER_FV_LOCAL_ONLY
  a_fv_run_offers_n :
  assert property (@(posedge clk)
      !rst_n || in_reset_q || !busy_q || busy || run_cut_q || run_quiet_q
      || (words_q == {1'b0, run_n_q}));
  a_fv_quiet_run_counts_n :
  assert property (@(posedge clk)
      !rst_n || in_reset_q || !summary_taken || run_cut_q || !run_quiet_q
      || (verdict_data[26:19] == 8'(run_n_q)));
`endif
endmodule

bind walker walker_props #(
    .NODES(NODES),
    .TIMEOUT_CYC(TIMEOUT_CYC),
    .RUN_W(RUN_W)
) u_walker_props (
    .clk(clk),
    .rst_n(rst_n),
    .idle(state == S_IDLE),
    .running(state inside {S_WAIT_X, S_WAIT_Y, S_CHECK}),
    .ends_in_verdict(state inside {S_VERDICT, S_SKIP, S_SUMMARY}),
    .cur_node(cur_node),
    .exp_bank(exp_bank),
    .rd_bank(bank.rd_bank),
    .active_bank(bank.active_bank),
    .active_validated(bank.active_validated),
    .run_start(ctl.run_start),
    .run_count(ctl.run_count),
    .run_quiet(ctl.run_quiet),
    .run_abort(ctl.run_abort),
    .run_periodic(ctl.run_periodic),
    .per_start(per.start),
    .busy(busy),
    .verdict_valid(verdict.valid),
    .verdict_ready(verdict.ready),
    .verdict_data(verdict.data)
);

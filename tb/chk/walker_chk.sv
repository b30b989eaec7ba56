// walker_chk: bound assertions of walker: x and verdict stream rules, one verdict per started
// experiment, bank isolation and the swap boundary, response ordering, the timeout boundary,
// the step bound, RUN bookkeeping and legal state.
module walker_chk
  import twig_seq_pkg::*;
#(
    parameter int X_W = 2,
    parameter int NODES = 32,
    parameter int W_W = 4,
    parameter int RUN_W = 8,
    parameter int TIMEOUT_CYC = 256
) (
    input logic clk,
    input logic rst_n,
    input logic x_valid,
    input logic x_ready,
    input logic [X_W-1:0] x_data,
    input logic y_valid,
    input logic y_ready,
    input logic busy,
    input logic run_start,
    input logic [RUN_W-1:0] run_count,
    input logic abort,
    input logic [$clog2(NODES*(2**W_W-1)+1)-1:0] budget,
    input logic ctl_busy,
    input logic [1:0] ctl_state,
    input logic [RUN_W-1:0] repeats_left,
    input logic [7:0] stray_count,
    input logic rd_bank,
    input logic active_bank,
    input logic swap_pending,
    input logic walker_idle,
    input logic verdict_valid,
    input logic verdict_ready,
    input logic [31:0] verdict_data,
    input logic st_idle,
    input logic st_wait_x,
    input logic st_wait_y,
    input logic st_verdict,
    input logic exp_bank,
    input logic [$clog2(NODES+1)-1:0] steps,
    input logic [$clog2(TIMEOUT_CYC+1)-1:0] timer,
    input logic start,
    input logic resp_accept
);
  localparam int STEP_W = $clog2(NODES + 1);
  localparam int SUM_W = $clog2(NODES * (2 ** W_W - 1) + 1);
  // An experiment in progress must reach its verdict within this many cycles (doc/spec.rst,
  // "Invariants"): at most NODES steps of at most TIMEOUT_CYC cycles each.
  localparam int VERDICT_BOUND = NODES * (TIMEOUT_CYC + 2);

  verdict_word_t verdict_word;
  assign verdict_word = verdict_data;

  logic x_transfer;
  logic waiting;
  logic stray_event;
  assign x_transfer = x_valid && x_ready;
  assign waiting = st_wait_x || st_wait_y;
  assign stray_event = y_valid && y_ready && !resp_accept;

  // ---------------------------------------------------------------- reference state
  // in_flight: an experiment has started and its verdict has not been taken yet.
  // x_pending: the current step's symbol was taken and its response not yet accepted.
  // x_count: symbols taken on x in the current experiment.
  // exp_budget: the budget in force when the current experiment started.
  // step_age: the spec's timeout count t, kept here from x_valid alone, independent of the
  //           walker's own counter: 1 in the first cycle x is valid for a step.
  // verdict_wait: cycles of the current experiment without a verdict valid.
  logic in_flight;
  logic x_pending;
  logic [STEP_W-1:0] x_count;
  logic [SUM_W-1:0] exp_budget;
  logic x_valid_prev;
  int step_age_q;
  int step_age;
  int verdict_wait;

  assign step_age = (x_valid && !x_valid_prev) ? 1 : step_age_q + 1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= 1'b0;
      x_pending <= 1'b0;
      x_count <= '0;
      exp_budget <= '0;
      x_valid_prev <= 1'b0;
      step_age_q <= 0;
      verdict_wait <= 0;
    end else begin
      if (start) begin
        in_flight <= 1'b1;
      end else if (verdict_valid && verdict_ready) begin
        in_flight <= 1'b0;
      end
      if (x_transfer) begin
        x_pending <= 1'b1;
      end else if (resp_accept || st_verdict) begin
        x_pending <= 1'b0;
      end
      if (start) begin
        exp_budget <= budget;
        x_count <= '0;
      end else if (x_transfer) begin
        x_count <= x_count + STEP_W'(1);
      end
      x_valid_prev <= x_valid;
      step_age_q   <= waiting ? step_age : 0;
      verdict_wait <= (in_flight && !verdict_valid) ? verdict_wait + 1 : 0;
    end
  end

  // ---------------------------------------------------------------- streams
  // x may be withdrawn only in the cycle its step times out.
  stream_chk #(
      .W(X_W),
      .ALLOW_DROP(1'b1)
  ) u_x_stream (
      .clk(clk),
      .rst_n(rst_n),
      .valid(x_valid),
      .ready(x_ready),
      .data(x_data),
      .drop_ok(st_wait_x && (step_age == TIMEOUT_CYC))
  );

  stream_chk #(
      .W(32),
      .ALLOW_DROP(1'b0)
  ) u_verdict_stream (
      .clk(clk),
      .rst_n(rst_n),
      .valid(verdict_valid),
      .ready(verdict_ready),
      .data(verdict_data),
      .drop_ok(1'b0)
  );

  // ---------------------------------------------------------------- state
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(
      {st_idle, st_wait_x, st_wait_y, st_verdict}
  ));

  a_x_valid_only_waiting_x :
  assert property (@(posedge clk) disable iff (!rst_n) x_valid == st_wait_x);

  a_verdict_valid_only_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid == st_verdict);

  a_ctl_state_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_state == (st_idle ? WS_IDLE : (st_verdict ? WS_VERDICT : WS_RUNNING)));

  a_start_only_in_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> st_idle);

  a_idle_left_only_by_start :
  assert property (@(posedge clk) disable iff (!rst_n) st_idle && !start |=> st_idle);

  a_start_leaves_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> !st_idle);

  // IDLE is reached only through a verdict taken by res_tx.
  a_idle_only_after_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) waiting |=> !st_idle);

  a_verdict_taken_to_idle :
  assert property (@(posedge clk) disable iff (!rst_n) st_verdict && verdict_ready |=> st_idle);

  // ---------------------------------------------------------------- one verdict per experiment
  a_one_experiment_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !in_flight);

  a_verdict_belongs_to_experiment :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid |-> in_flight);

  a_in_flight_until_verdict_taken :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight == !st_idle);

  a_verdict_in_bounded_time :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_wait <= VERDICT_BOUND);

  a_verdict_word_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> (verdict_word.rtype == RTYPE_VERDICT) && (verdict_word.status <= ST_BUDGET));

  // steps counts exactly the symbols the target took, and so does the verdict.
  a_steps_count_taken_symbols :
  assert property (@(posedge clk) disable iff (!rst_n) !st_idle |-> steps == x_count);

  a_verdict_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> verdict_word.steps == R_STEPS_W'(x_count));

  // Symbols are applied only within the budget taken at the start.
  a_verdict_sum_within_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> verdict_word.weight_sum <= R_SUM_W'(exp_budget));

  // Every verdict but OK names the node where the experiment ended.
  a_verdict_node_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && (verdict_word.status != ST_OK) |-> verdict_word.leaf < R_LEAF_W'(NODES));

  a_steps_bound :
  assert property (@(posedge clk) disable iff (!rst_n) steps <= STEP_W'(NODES));

  // ---------------------------------------------------------------- responses
  a_response_after_x_taken :
  assert property (@(posedge clk) disable iff (!rst_n) resp_accept |-> x_pending);

  a_one_symbol_per_response :
  assert property (@(posedge clk) disable iff (!rst_n) x_transfer |-> !x_pending);

  a_response_is_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) resp_accept |-> y_valid && y_ready);

  a_waited_response_taken :
  assert property (@(posedge clk) disable iff (!rst_n) st_wait_y && y_valid |-> resp_accept);

  a_y_ready_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n) y_ready);

  a_stray_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      stray_event && (stray_count != 8'hFF) |=> stray_count == $past(
      stray_count
  ) + 8'd1);

  a_stray_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !stray_event || (stray_count == 8'hFF) |=> $stable(
      stray_count
  ));

  // ---------------------------------------------------------------- timeout
  a_timer_is_step_age :
  assert property (@(posedge clk) disable iff (!rst_n) waiting |-> int'(timer) == step_age);

  a_step_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n) waiting |-> step_age <= TIMEOUT_CYC);

  a_timeout_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting && (step_age == TIMEOUT_CYC) && !resp_accept
      |=> st_verdict && (verdict_word.status == ST_TIMEOUT));

  a_no_early_timeout :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting && (step_age < TIMEOUT_CYC) && !resp_accept |=> waiting);

  // ---------------------------------------------------------------- bank isolation and swap
  // The read port addresses the active pointer in IDLE and the latched bank otherwise; with the
  // swap held off during experiments both are always the active bank.
  a_rd_bank_is_active :
  assert property (@(posedge clk) disable iff (!rst_n) rd_bank == active_bank);

  a_exp_bank_is_active :
  assert property (@(posedge clk) disable iff (!rst_n) !st_idle |-> exp_bank == active_bank);

  a_exp_bank_constant :
  assert property (@(posedge clk) disable iff (!rst_n) !st_idle |=> st_idle || $stable(exp_bank));

  a_no_start_while_swap_pending :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !swap_pending);

  a_walker_idle_flag :
  assert property (@(posedge clk) disable iff (!rst_n) walker_idle == (st_idle && !start));

  // $past(rst_n): a one-cycle reset may move the pointer back to bank A behind a running walker.
  a_pointer_moves_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$stable(
      active_bank
  ) |-> $past(
      walker_idle
  ));

  // ---------------------------------------------------------------- RUN bookkeeping
  // cmd_rx sends run_start only while busy is low.
  a_run_start_when_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) run_start |-> !busy);

  a_busy_covers_run :
  assert property (@(posedge clk) disable iff (!rst_n) busy == (!st_idle || (repeats_left != '0)));

  a_ctl_busy_is_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_busy == busy);

  a_run_start_sets_busy :
  assert property (@(posedge clk) disable iff (!rst_n) run_start && (run_count != '0) |=> busy);

  a_run_start_loads_repeats :
  assert property (@(posedge clk) disable iff (!rst_n) run_start |=> repeats_left == ($past(
      run_count
  ) - RUN_W'($past(
      start
  ))));

  a_start_takes_one_repeat :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && !run_start |=> repeats_left == $past(
      repeats_left
  ) - RUN_W'(1));

  a_abort_clears_repeats :
  assert property (@(posedge clk) disable iff (!rst_n) abort && !run_start |=> repeats_left == '0);

  a_repeats_held :
  assert property (@(posedge clk) disable iff (!rst_n) !start && !run_start && !abort |=> $stable(
      repeats_left
  ));
endmodule

bind walker walker_chk #(
    .X_W(X_W),
    .NODES(NODES),
    .W_W(W_W),
    .RUN_W(RUN_W),
    .TIMEOUT_CYC(TIMEOUT_CYC)
) u_walker_chk (
    .clk(clk),
    .rst_n(rst_n),
    .x_valid(x_valid),
    .x_ready(x_ready),
    .x_data(x_data),
    .y_valid(y_valid),
    .y_ready(y_ready),
    .busy(busy),
    .run_start(ctl.run_start),
    .run_count(ctl.run_count),
    .abort(ctl.run_abort),
    .budget(ctl.budget),
    .ctl_busy(ctl.busy),
    .ctl_state(ctl.state),
    .repeats_left(ctl.repeats_left),
    .stray_count(ctl.stray_count),
    .rd_bank(bank.rd_bank),
    .active_bank(bank.active_bank),
    .swap_pending(bank.swap_pending),
    .walker_idle(bank.walker_idle),
    .verdict_valid(verdict.valid),
    .verdict_ready(verdict.ready),
    .verdict_data(verdict.data),
    .st_idle(state == S_IDLE),
    .st_wait_x(state == S_WAIT_X),
    .st_wait_y(state == S_WAIT_Y),
    .st_verdict(state == S_VERDICT),
    .exp_bank(exp_bank),
    .steps(steps),
    .timer(timer),
    .start(start),
    .resp_accept(resp_accept)
);

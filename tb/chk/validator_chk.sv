// validator_chk: bound assertions of the validator: one done per start within NODES+2 cycles,
// the validated-flag write at done, consistent result fields and a legal state.
module validator_chk
  import twig_seq_pkg::*;
#(
    parameter int NODES = 32,
    parameter int W_W = 4,
    localparam int NODE_W = $clog2(NODES),
    localparam int SUM_W = $clog2(NODES * (2 ** W_W - 1) + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [SUM_W-1:0] budget,
    input logic done,
    input logic pass,
    input logic [3:0] reason,
    input logic [NODE_W-1:0] node,
    input logic [SUM_W-1:0] weight,
    input logic set_valid,
    input logic set_pass,
    input logic state_idle,
    input logic state_legal
);
  localparam int DONE_LIMIT = NODES + 2;
  localparam int AGE_W = $clog2(DONE_LIMIT + 2);

  // A pass is pending from the edge that takes start to the edge that ends done; age is the
  // number of cycles since start, 1 in the first cycle after it.
  logic pending;
  logic [AGE_W-1:0] age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
      age <= '0;
    end else if (start) begin
      pending <= 1'b1;
      age <= AGE_W'(1);
    end else if (done) begin
      pending <= 1'b0;
      age <= '0;
    end else if (pending && (age != '1)) begin
      age <= age + 1'b1;
    end
  end

  // ---------------------------------------------------------------- start and done
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) state_legal);

  a_start_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state_idle && !pending);

  a_done_needs_start :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> pending);

  a_done_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  a_done_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending && !done |-> (int'(age) < DONE_LIMIT));

  a_set_valid_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) set_valid == done);

  a_set_pass_is_pass :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> (set_pass == pass));

  // cmd_rx holds the budget for the whole pass.
  a_budget_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pending && !done |=> $stable(
      budget
  ));

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({start, done, set_valid}));

  // ---------------------------------------------------------------- result fields
  a_pass_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && pass |-> (reason == VF_NONE) && (node == '0) && (weight <= budget));

  a_fail_reason_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && !pass |-> (reason inside {VF_BAD_SYMBOL, VF_BAD_CHILD, VF_NO_ROOT, VF_OVER_BUDGET}));

  a_root_faults_name_node0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && ((reason == VF_NO_ROOT) || (reason == VF_OVER_BUDGET)) |-> (node == '0));

  a_over_budget_weight :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && (reason == VF_OVER_BUDGET) |-> (weight > budget));

  a_fail_weight_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && !pass && (reason != VF_OVER_BUDGET) |-> (weight == '0));

  // ---------------------------------------------------------------- coverage
  c_pass :
  cover property (@(posedge clk) disable iff (!rst_n) done && pass);
  c_bad_symbol :
  cover property (@(posedge clk) disable iff (!rst_n) done && (reason == VF_BAD_SYMBOL));
  c_bad_child :
  cover property (@(posedge clk) disable iff (!rst_n) done && (reason == VF_BAD_CHILD));
  c_no_root :
  cover property (@(posedge clk) disable iff (!rst_n) done && (reason == VF_NO_ROOT));
  c_over_budget :
  cover property (@(posedge clk) disable iff (!rst_n) done && (reason == VF_OVER_BUDGET));
  c_pass_at_budget :
  cover property (@(posedge clk) disable iff (!rst_n) done && pass && (weight == budget));
endmodule

bind validator validator_chk #(
    .NODES(NODES),
    .W_W  (W_W)
) u_validator_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start(ctl.start),
    .budget(ctl.budget),
    .done(ctl.done),
    .pass(ctl.pass),
    .reason(ctl.reason),
    .node(ctl.node),
    .weight(ctl.weight),
    .set_valid(bank.set_valid),
    .set_pass(bank.set_pass),
    .state_idle(state == S_IDLE),
    .state_legal(state inside {S_IDLE, S_SCAN, S_DONE})
);

// validator_chk: bound assertions of the validator: one done per start within NODES+4 cycles, the
// bank operand latched at start, the flag write at done, consistent result fields, TABLE_PARITY
// from the start cycle, the READ answer in the cycle after the request, and a legal state.
module validator_chk
  import twig_seq_pkg::*;
#(
    parameter int X_W = 2,
    parameter int Y_W = 2,
    parameter int NODES = 32,
    parameter int W_W = 4,
    localparam int NODE_W = $clog2(NODES),
    localparam int SUM_W = $clog2(NODES * (2 ** W_W - 1) + 1),
    localparam int NRESP = 2 ** Y_W,
    localparam int NSYM = 2 ** X_W
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic start_active,
    input logic [SUM_W-1:0] budget,
    input logic done,
    input logic pass,
    input logic bank,
    input logic recheck,
    input logic [3:0] reason,
    input logic [NODE_W-1:0] node,
    input logic [SUM_W-1:0] weight,
    input logic rd_req,
    input logic rd_ack,
    input logic set_valid,
    input logic set_bank,
    input logic set_pass,
    input logic active_bank,
    input logic port_bank,
    input logic [NSYM-1:0][W_W-1:0] port_weight,
    input logic [NSYM-1:0] port_weight_par,
    input logic [NRESP-1:0] port_yalpha,
    input logic port_yalpha_par,
    input logic state_legal
);
  localparam int DONE_LIMIT = NODES + 4;
  localparam int AGE_W = $clog2(DONE_LIMIT + 2);

  // A pass is pending from the edge that takes start to the edge that ends done; age is the
  // number of cycles since start, 1 in the first cycle after it. checked_bank, recheck_q and
  // table_bad_q hold what the start cycle decided.
  logic pending;
  logic [AGE_W-1:0] age;
  logic checked_bank;
  logic recheck_q;
  logic table_bad_q;
  logic table_bad;

  always_comb begin
    table_bad = ^{port_yalpha, port_yalpha_par};
    for (int sym = 0; sym < NSYM; sym++) table_bad |= ^{port_weight[sym], port_weight_par[sym]};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
      age <= '0;
      checked_bank <= 1'b0;
      recheck_q <= 1'b0;
      table_bad_q <= 1'b0;
    end else if (start) begin
      pending <= 1'b1;
      age <= AGE_W'(1);
      checked_bank <= start_active ? active_bank : !active_bank;
      recheck_q <= start_active;
      table_bad_q <= table_bad;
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
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !pending && !rd_req);

  a_done_needs_start :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> pending);

  a_done_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  a_done_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending && !done |-> (int'(age) < DONE_LIMIT));

  a_set_valid_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) set_valid == done);

  a_set_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> (set_pass == pass) && (set_bank == bank));

  // The bank operand: resolved from the pointer in the start cycle, read for the whole pass.
  a_start_reads_operand :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> port_bank == (start_active ? active_bank : !active_bank));

  a_pass_reads_latched_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending && !done |-> port_bank == checked_bank);

  a_done_bank_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> (bank == checked_bank) && (recheck == recheck_q));

  // cmd_rx holds the budget for the whole pass.
  a_budget_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pending && !done |=> $stable(
      budget
  ));

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {start, done, set_valid, rd_req, rd_ack}
  ));

  // ---------------------------------------------------------------- result fields
  a_pass_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && pass |-> (reason == VF_NONE) && (node == '0) && (weight <= budget));

  a_fail_reason_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && !pass |-> (reason inside {VF_BAD_SYMBOL, VF_BAD_CHILD, VF_NO_ROOT, VF_OVER_BUDGET,
                                          VF_PARITY, VF_TABLE_PARITY}));

  a_root_faults_name_node0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && (reason inside {VF_NO_ROOT, VF_OVER_BUDGET, VF_TABLE_PARITY}) |-> (node == '0));

  a_over_budget_weight :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && (reason == VF_OVER_BUDGET) |-> (weight > budget));

  a_fail_weight_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && !pass && (reason != VF_OVER_BUDGET) |-> (weight == '0));

  // TABLE_PARITY is decided by the weights and alphabet read in the start cycle.
  a_table_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> ((reason == VF_TABLE_PARITY) == table_bad_q));

  // ---------------------------------------------------------------- READ service
  a_read_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req |-> !pending);

  a_read_ack_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && rd_req |=> rd_ack);

  a_read_ack_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) rd_ack |-> $past(rd_req) && $past(rst_n));

  // ---------------------------------------------------------------- coverage
  c_pass :
  cover property (@(posedge clk) disable iff (!rst_n) done && pass);
  c_recheck :
  cover property (@(posedge clk) disable iff (!rst_n) done && recheck);
  c_bad_symbol :
  cover property (@(posedge clk) disable iff (!rst_n) done && (reason == VF_BAD_SYMBOL));
  c_bad_child :
  cover property (@(posedge clk) disable iff (!rst_n) done && (reason == VF_BAD_CHILD));
  c_no_root :
  cover property (@(posedge clk) disable iff (!rst_n) done && (reason == VF_NO_ROOT));
  c_over_budget :
  cover property (@(posedge clk) disable iff (!rst_n) done && (reason == VF_OVER_BUDGET));
  c_parity :
  cover property (@(posedge clk) disable iff (!rst_n) done && (reason == VF_PARITY));
  c_table_parity :
  cover property (@(posedge clk) disable iff (!rst_n) done && (reason == VF_TABLE_PARITY));
  c_pass_at_budget :
  cover property (@(posedge clk) disable iff (!rst_n) done && pass && (weight == budget));
  c_read :
  cover property (@(posedge clk) disable iff (!rst_n) rd_ack);
endmodule

bind validator validator_chk #(
    .X_W  (X_W),
    .Y_W  (Y_W),
    .NODES(NODES),
    .W_W  (W_W)
) u_validator_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start(ctl.start),
    .start_active(ctl.start_active),
    .budget(ctl.budget),
    .done(ctl.done),
    .pass(ctl.pass),
    .bank(ctl.bank),
    .recheck(ctl.recheck),
    .reason(ctl.reason),
    .node(ctl.node),
    .weight(ctl.weight),
    .rd_req(ctl.rd_req),
    .rd_ack(ctl.rd_ack),
    .set_valid(bank.set_valid),
    .set_bank(bank.set_bank),
    .set_pass(bank.set_pass),
    .active_bank(bank.active_bank),
    .port_bank(bank.rd_bank),
    .port_weight(bank.rd_weight),
    .port_weight_par(bank.rd_weight_par),
    .port_yalpha(bank.rd_yalpha),
    .port_yalpha_par(bank.rd_yalpha_par),
    .state_legal(state inside {S_IDLE, S_SCAN, S_DONE})
);

// tree_bank_chk: bound assertions of tree_bank: bank isolation (no write reaches the active bank),
// the swap protocol, the validated flags and legal control values.
module tree_bank_chk
  import twig_seq_pkg::*;
#(
    parameter int X_W = 2,
    parameter int Y_W = 2,
    parameter int NODES = 32,
    parameter int W_W = 4,
    parameter int LABEL_W = 5,
    localparam int NODE_W = $clog2(NODES),
    localparam int VAL_W = (NODE_W > LABEL_W) ? NODE_W : LABEL_W,
    localparam int NRESP = 2 ** Y_W,
    localparam int NSYM = 2 ** X_W
) (
    input logic clk,
    input logic rst_n,
    input logic wr_valid,
    input logic [2:0] wr_op,
    input logic wr_bank,
    input logic wr_accept,
    input logic swap_req,
    input logic swap_ack,
    input logic walker_idle,
    input logic active_bank,
    input logic [1:0] validated,
    input logic set_valid,
    input logic set_pass,
    input logic [1:0][NODES-1:0] node_used,
    input logic [1:0][NSYM-1:0][W_W-1:0] sym_weight,
    input logic [1:0][NRESP-1:0] yalpha,
    input logic [1:0][NODES-1:0][X_W-1:0] node_sym,
    input logic [1:0][NODES-1:0] node_sync,
    input logic [1:0][NODES-1:0][NRESP-1:0][1:0] branch_kind,
    input logic [1:0][NODES-1:0][NRESP-1:0][VAL_W-1:0] branch_value
);
  // Everything a bank holds, flattened, so one $stable covers the whole bank.
  localparam int STATE_W = NODES + NSYM * W_W + NRESP + 1 + NODES * (X_W + 1 + NRESP * (2 + VAL_W));

  logic [1:0][STATE_W-1:0] bank_state;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_state[bank] = {
        node_used[bank],
        sym_weight[bank],
        yalpha[bank],
        validated[bank],
        node_sym[bank],
        node_sync[bank],
        branch_kind[bank],
        branch_value[bank]
      };
    end
  end

  // rst_n appears in the antecedents as well as in disable iff: the reset is synchronous, so an
  // edge where rst_n is low legitimately clears both banks.

  // ---------------------------------------------------------------- bank isolation
  // Nothing at all changes the active bank: writes naming it are refused, the validator's flag
  // write goes to the shadow bank.
  a_active_a_untouched :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (active_bank == BANK_A) |=> $stable(
      bank_state[BANK_A]
  ));

  a_active_b_untouched :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (active_bank == BANK_B) |=> $stable(
      bank_state[BANK_B]
  ));

  // The same property in the one-expression form a formal run takes.
  a_no_write_to_active :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_accept && (wr_bank == active_bank)));

  a_refused_write_has_no_effect :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_accept == (wr_valid && (wr_bank != active_bank)));

  // The shadow bank changes only by a write naming it or by the validator's flag write.
  a_shadow_b_changes_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (active_bank == BANK_A) && !(wr_valid && (wr_bank == BANK_B)) && !set_valid
      |=> $stable(
      bank_state[BANK_B]
  ));

  a_shadow_a_changes_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (active_bank == BANK_B) && !(wr_valid && (wr_bank == BANK_A)) && !set_valid
      |=> $stable(
      bank_state[BANK_A]
  ));

  // ---------------------------------------------------------------- swap
  a_swap_ack_rule :
  assert property (@(posedge clk) disable iff (!rst_n) swap_ack == (swap_req && walker_idle));

  a_swap_ack_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) swap_ack |-> swap_req);

  a_pointer_flips_at_ack :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && swap_ack |=> (active_bank != $past(
      active_bank
  )));

  a_pointer_held_otherwise :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !(swap_req && walker_idle) |=> $stable(
      active_bank
  ));

  // cmd_rx holds the request until it is acknowledged, and drops it right after: a request
  // still high in the next cycle with the walker still idle would flip the pointer back.
  a_swap_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) swap_req && !swap_ack |=> swap_req);

  a_swap_req_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && swap_ack |=> !swap_req);

  // ---------------------------------------------------------------- validated flags
  a_write_clears_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && wr_valid && (wr_bank == BANK_A) && (active_bank != BANK_A) |=> !validated[BANK_A]);

  a_write_clears_valid_b :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && wr_valid && (wr_bank == BANK_B) && (active_bank != BANK_B) |=> !validated[BANK_B]);

  // Only a passing validation of the shadow bank sets its flag.
  a_valid_a_rises_by_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !validated[BANK_A] && !(set_valid && set_pass && (active_bank == BANK_B))
      |=> !validated[BANK_A]);

  a_valid_b_rises_by_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !validated[BANK_B] && !(set_valid && set_pass && (active_bank == BANK_A))
      |=> !validated[BANK_B]);

  a_set_valid_writes_shadow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && set_valid && (active_bank == BANK_B) && !(wr_valid && (wr_bank == BANK_A))
      |=> (validated[BANK_A] == $past(
      set_pass
  )));

  a_set_valid_writes_shadow_b :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && set_valid && (active_bank == BANK_A) && !(wr_valid && (wr_bank == BANK_B))
      |=> (validated[BANK_B] == $past(
      set_pass
  )));

  // ---------------------------------------------------------------- reset and legal values
  a_reset_state :
  assert property (@(posedge clk)
      !rst_n |=> (active_bank == BANK_A) && (validated == 2'b00) && (node_used == '0));

  a_wr_op_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> (wr_op inside {WROP_CLEAR, WROP_WEIGHT, WROP_YALPHA, WROP_NODE, WROP_BRANCH}));

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {wr_valid, swap_req, walker_idle, set_valid, active_bank, validated}
  ));

  // ---------------------------------------------------------------- coverage
  c_swap_taken :
  cover property (@(posedge clk) disable iff (!rst_n) swap_ack);
  c_swap_waits :
  cover property (@(posedge clk) disable iff (!rst_n) swap_req && !walker_idle);
  c_write_refused :
  cover property (@(posedge clk) disable iff (!rst_n) wr_valid && (wr_bank == active_bank));
  c_validated_pass :
  cover property (@(posedge clk) disable iff (!rst_n) set_valid && set_pass);
endmodule

bind tree_bank tree_bank_chk #(
    .X_W(X_W),
    .Y_W(Y_W),
    .NODES(NODES),
    .W_W(W_W),
    .LABEL_W(LABEL_W)
) u_tree_bank_chk (
    .clk(clk),
    .rst_n(rst_n),
    .wr_valid(ctl.wr_valid),
    .wr_op(ctl.wr_op),
    .wr_bank(ctl.wr_bank),
    .wr_accept(wr_accept),
    .swap_req(ctl.swap_req),
    .swap_ack(ctl.swap_ack),
    .walker_idle(walk.walker_idle),
    .active_bank(active_bank),
    .validated(validated),
    .set_valid(val.set_valid),
    .set_pass(val.set_pass),
    .node_used(node_used),
    .sym_weight(sym_weight),
    .yalpha(yalpha),
    .node_sym(node_sym),
    .node_sync(node_sync),
    .branch_kind(branch_kind),
    .branch_value(branch_value)
);

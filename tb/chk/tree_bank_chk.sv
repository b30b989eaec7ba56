// tree_bank_chk: bound assertions of tree_bank: bank isolation, no write in a swap cycle, good
// parity on every write, the swap protocol, the validated-flag rules, the candidate header ports
// and the reset state. A bench
// that deposits an upset into the bank flops increments upset_count in the same cycle.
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
    input logic [NODE_W-1:0] wr_node,
    input logic [Y_W-1:0] wr_resp,
    input logic [X_W-1:0] wr_sym,
    input logic swap_req,
    input logic swap_ack,
    input logic walker_idle,
    input logic active_bank,
    input logic [1:0] validated,
    input logic active_validated,
    input logic swap_pending,
    input logic bank_err,
    input logic walk_rd_bank,
    input logic [NRESP-1:0][NODE_W-1:0] cand_node,
    input logic [NRESP-1:0] cand_used,
    input logic [NRESP-1:0] cand_sync,
    input logic [NRESP-1:0][X_W-1:0] cand_sym,
    input logic [NRESP-1:0] cand_hdr_par,
    input logic set_valid,
    input logic set_bank,
    input logic set_pass,
    input logic [1:0][NODES-1:0] node_used,
    input logic [1:0][NODES-1:0] node_sync,
    input logic [1:0][NODES-1:0][X_W-1:0] node_sym,
    input logic [1:0][NODES-1:0] node_hdr_par,
    input logic [1:0][NODES-1:0][NRESP-1:0][1:0] branch_kind,
    input logic [1:0][NODES-1:0][NRESP-1:0][VAL_W-1:0] branch_value,
    input logic [1:0][NODES-1:0][NRESP-1:0] branch_par,
    input logic [1:0][NSYM-1:0][W_W-1:0] sym_weight,
    input logic [1:0][NSYM-1:0] sym_weight_par,
    input logic [1:0][NRESP-1:0] yalpha,
    input logic [1:0] yalpha_par
);
  // Everything a bank stores, flattened, so one $stable covers the whole bank (the validated
  // flag is control state, checked on its own).
  localparam int STATE_W = NODES * (X_W + 3) + NODES * NRESP * (VAL_W + 3) + NSYM * (W_W + 1) +
      NRESP + 1;

  // Incremented by a bench in each cycle in which it deposits an upset into the bank flops.
  int upset_count = 0;

  logic [1:0][STATE_W-1:0] bank_state;
  logic swap_taken;
  logic wr_taken;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_state[bank] = {
        node_used[bank],
        node_sync[bank],
        node_sym[bank],
        node_hdr_par[bank],
        branch_kind[bank],
        branch_value[bank],
        branch_par[bank],
        sym_weight[bank],
        sym_weight_par[bank],
        yalpha[bank],
        yalpha_par[bank]
      };
    end
  end

  assign swap_taken = swap_req && walker_idle;
  assign wr_taken   = wr_valid && (wr_bank != active_bank) && !swap_taken;

  // Parity of the items a write stores, read back after its edge.
  function automatic logic hdr_bad(input logic bank, input logic [NODE_W-1:0] node);
    return ^{node_used[bank][node], node_sync[bank][node], node_sym[bank][node],
             node_hdr_par[bank][node]};
  endfunction

  function automatic logic slot_bad(input logic bank, input logic [NODE_W-1:0] node,
                                    input logic [Y_W-1:0] resp);
    return ^{branch_kind[bank][node][resp], branch_value[bank][node][resp],
             branch_par[bank][node][resp]};
  endfunction

  function automatic logic node_bad(input logic bank, input logic [NODE_W-1:0] node);
    logic bad = hdr_bad(bank, node);
    for (int resp = 0; resp < NRESP; resp++) bad |= slot_bad(bank, node, Y_W'(resp));
    return bad;
  endfunction

  function automatic logic table_bad(input logic bank);
    logic bad = ^{yalpha[bank], yalpha_par[bank]};
    for (int sym = 0; sym < NSYM; sym++) bad |= ^{sym_weight[bank][sym], sym_weight_par[bank][sym]};
    return bad;
  endfunction

  function automatic logic all_headers_zero(input logic bank);
    return (node_used[bank] == '0) && (node_sync[bank] == '0) && (node_sym[bank] == '0) &&
        (node_hdr_par[bank] == '0);
  endfunction

  function automatic logic tables_zero(input logic bank);
    return (sym_weight[bank] == '0) && (sym_weight_par[bank] == '0) && (yalpha[bank] == '0) &&
        (yalpha_par[bank] == '0);
  endfunction

  // WR_NODE writes every slot NONE, value 0, parity 0.
  function automatic logic slots_none(input logic bank, input logic [NODE_W-1:0] node);
    return (branch_kind[bank][node] == '0) && (branch_value[bank][node] == '0) &&
        (branch_par[bank][node] == '0);
  endfunction

  // rst_n appears in the antecedents as well as in disable iff: the reset is synchronous, so an
  // edge where rst_n is low legitimately clears both banks.

  // ---------------------------------------------------------------- bank isolation
  // Nothing but an upset changes the active bank's storage: writes naming it are refused.
  a_active_a_untouched :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (active_bank == BANK_A) |=> $stable(
      bank_state[BANK_A]
  ) || $changed(
      upset_count
  ));

  a_active_b_untouched :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (active_bank == BANK_B) |=> $stable(
      bank_state[BANK_B]
  ) || $changed(
      upset_count
  ));

  // The shadow bank's storage changes only by a write naming it.
  a_shadow_b_changes_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (active_bank == BANK_A) && !(wr_taken && (wr_bank == BANK_B)) |=> $stable(
      bank_state[BANK_B]
  ) || $changed(
      upset_count
  ));

  a_shadow_a_changes_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (active_bank == BANK_B) && !(wr_taken && (wr_bank == BANK_A)) |=> $stable(
      bank_state[BANK_A]
  ) || $changed(
      upset_count
  ));

  // No write lands in the cycle of a swap: both banks keep their storage over that edge.
  a_no_write_in_swap_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && swap_taken |=> $stable(
      bank_state
  ) || $changed(
      upset_count
  ));

  // ---------------------------------------------------------------- parity on write
  a_node_write_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && wr_taken && (wr_op == WROP_NODE) |=> ( !node_bad(
      $past(wr_bank), $past(wr_node)
  ) && slots_none(
      $past(wr_bank), $past(wr_node)
  ) && node_used[$past(
      wr_bank
  )][$past(
      wr_node
  )]) || $changed(
      upset_count
  ));

  a_branch_write_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && wr_taken && (wr_op == WROP_BRANCH) |=> ( !slot_bad(
      $past(wr_bank), $past(wr_node), $past(wr_resp)
  )) || $changed(
      upset_count
  ));

  // A NONE branch stores value 0.
  a_none_stores_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && wr_taken && (wr_op == WROP_BRANCH)
      |=> ( (branch_kind[$past(
      wr_bank
  )][$past(
      wr_node
  )][$past(
      wr_resp
  )] != KIND_NONE) || (branch_value[$past(
      wr_bank
  )][$past(
      wr_node
  )][$past(
      wr_resp
  )] == '0)) || $changed(
      upset_count
  ));

  a_weight_write_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && wr_taken && (wr_op == WROP_WEIGHT) |=> ( !(^{
      sym_weight[$past(
      wr_bank
  )][$past(
      wr_sym
  )], sym_weight_par[$past(
      wr_bank
  )][$past(
      wr_sym
  )]})) || $changed(
      upset_count
  ));

  a_yalpha_write_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && wr_taken && (wr_op == WROP_YALPHA) |=> ( !(^{
      yalpha[$past(
      wr_bank
  )], yalpha_par[$past(
      wr_bank
  )]})) || $changed(
      upset_count
  ));

  a_clear_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && wr_taken && (wr_op == WROP_CLEAR) |=> ( all_headers_zero(
      $past(wr_bank)
  ) && tables_zero(
      $past(wr_bank)
  ) && !validated[$past(
      wr_bank
  )]) || $changed(
      upset_count
  ));

  // ---------------------------------------------------------------- swap
  a_swap_ack_rule :
  assert property (@(posedge clk) disable iff (!rst_n) swap_ack == swap_taken);

  a_swap_pending_is_req :
  assert property (@(posedge clk) disable iff (!rst_n) swap_pending == swap_req);

  a_pointer_flips_at_ack :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && swap_ack |=> (active_bank != $past(
      active_bank
  )));

  a_pointer_held_otherwise :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !swap_taken |=> $stable(
      active_bank
  ));

  // cmd_rx holds the request until it is acknowledged, and drops it right after: a request
  // still high in the next cycle with the walker still idle would flip the pointer back.
  a_swap_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) swap_req && !swap_ack |=> swap_req);

  a_swap_req_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && swap_ack |=> !swap_req);

  // ---------------------------------------------------------------- validated flags
  a_active_validated :
  assert property (@(posedge clk) disable iff (!rst_n) active_validated == validated[active_bank]);

  a_write_clears_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && wr_taken && (wr_bank == BANK_A) |=> !validated[BANK_A]);

  a_write_clears_valid_b :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && wr_taken && (wr_bank == BANK_B) |=> !validated[BANK_B]);

  // A pass sets only the shadow bank's flag, and only one the same edge does not clear.
  a_valid_a_rises_by_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !validated[BANK_A] &&
      !(set_valid && set_pass && (set_bank == BANK_A) && (active_bank == BANK_B))
      |=> !validated[BANK_A]);

  a_valid_b_rises_by_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !validated[BANK_B] &&
      !(set_valid && set_pass && (set_bank == BANK_B) && (active_bank == BANK_A))
      |=> !validated[BANK_B]);

  a_pass_sets_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && set_valid && set_pass && (set_bank != active_bank) &&
      !(wr_taken && (wr_bank == set_bank)) && !(bank_err && (walk_rd_bank == set_bank))
      |=> validated[$past(
      set_bank
  )]);

  a_fail_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && set_valid && !set_pass |=> !validated[$past(
      set_bank
  )]);

  a_bank_err_clears :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && bank_err |=> !validated[$past(
      walk_rd_bank
  )]);

  // A flag falls only by a write, CLEAR, a fail or bank_err on its bank.
  a_valid_a_falls_by_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && validated[BANK_A] && !(wr_taken && (wr_bank == BANK_A)) &&
      !(set_valid && !set_pass && (set_bank == BANK_A)) && !(bank_err && (walk_rd_bank == BANK_A))
      |=> validated[BANK_A]);

  a_valid_b_falls_by_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && validated[BANK_B] && !(wr_taken && (wr_bank == BANK_B)) &&
      !(set_valid && !set_pass && (set_bank == BANK_B)) && !(bank_err && (walk_rd_bank == BANK_B))
      |=> validated[BANK_B]);

  // ---------------------------------------------------------------- reset and legal values
  // An upset deposited in the first cycle out of reset is stimulus, not a reset fault.
  a_reset_state :
  assert property (@(posedge clk)
      !rst_n |=> (active_bank == BANK_A) && (validated == 2'b00) && all_headers_zero(
      BANK_A
  ) && all_headers_zero(
      BANK_B
  ) && tables_zero(
      BANK_A
  ) && tables_zero(
      BANK_B
  ) || $changed(
      upset_count
  ));

  a_wr_op_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> (wr_op inside {WROP_CLEAR, WROP_WEIGHT, WROP_YALPHA, WROP_NODE, WROP_BRANCH}));

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {wr_valid, swap_req, walker_idle, set_valid, bank_err, active_bank, validated, swap_ack}
  ));

  // ---------------------------------------------------------------- coverage
  c_swap_taken :
  cover property (@(posedge clk) disable iff (!rst_n) swap_ack);
  c_swap_waits :
  cover property (@(posedge clk) disable iff (!rst_n) swap_req && !walker_idle);
  c_write_refused :
  cover property (@(posedge clk) disable iff (!rst_n) wr_valid && (wr_bank == active_bank));
  c_write_in_swap_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) wr_valid && swap_taken);
  c_validated_pass :
  cover property (@(posedge clk) disable iff (!rst_n) set_valid && set_pass);
  c_pass_on_active :
  cover property (@(posedge clk) disable iff (!rst_n)
      set_valid && set_pass && (set_bank == active_bank));
  c_bank_err :
  cover property (@(posedge clk) disable iff (!rst_n) bank_err);
  // ---------------------------------------------------------------- candidate header ports
  // Port y returns the stored header and parity bit of the node cand_node[y] on the walker's
  // bank, as the main port does for rd_node.
  for (genvar resp = 0; resp < NRESP; resp++) begin : g_cand
    a_cand_port_header :
    assert property (@(posedge clk) disable iff (!rst_n)
        (cand_node[resp] >= NODE_W'(NODES)) ||
        ({cand_used[resp], cand_sync[resp], cand_sym[resp], cand_hdr_par[resp]} == {
         node_used[walk_rd_bank][cand_node[resp]],
         node_sync[walk_rd_bank][cand_node[resp]],
         node_sym[walk_rd_bank][cand_node[resp]],
         node_hdr_par[walk_rd_bank][cand_node[resp]]
     }));
  end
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
    .wr_node(ctl.wr_node),
    .wr_resp(ctl.wr_resp),
    .wr_sym(ctl.wr_sym),
    .swap_req(ctl.swap_req),
    .swap_ack(ctl.swap_ack),
    .walker_idle(walk.walker_idle),
    .active_bank(ctl.active_bank),
    .validated(ctl.validated),
    .active_validated(walk.active_validated),
    .swap_pending(walk.swap_pending),
    .bank_err(walk.bank_err),
    .walk_rd_bank(walk.rd_bank),
    .cand_node(walk.cand_node),
    .cand_used(walk.cand_used),
    .cand_sync(walk.cand_sync),
    .cand_sym(walk.cand_sym),
    .cand_hdr_par(walk.cand_hdr_par),
    .set_valid(val.set_valid),
    .set_bank(val.set_bank),
    .set_pass(val.set_pass),
    .node_used(node_used),
    .node_sync(node_sync),
    .node_sym(node_sym),
    .node_hdr_par(node_hdr_par),
    .branch_kind(branch_kind),
    .branch_value(branch_value),
    .branch_par(branch_par),
    .sym_weight(sym_weight),
    .sym_weight_par(sym_weight_par),
    .yalpha(yalpha),
    .yalpha_par(yalpha_par)
);

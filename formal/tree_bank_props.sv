// tree_bank_props: the formal checker of bank isolation at tree_bank, bound into it for
// SymbiYosys. Storage is watched at one probe node, any node (a free constant), with the symbol
// weights and the alphabet; the twins in simulation are in tb/chk/tree_bank_chk.sv.
module tree_bank_props #(
    parameter int X_W   = 2,
    parameter int Y_W   = 2,
    parameter int NODES = 32,
    parameter int W_W   = 4,
    parameter int VAL_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic active_bank,
    input logic walker_idle,
    input logic [1:0][NODES-1:0] node_used,
    input logic [1:0][NODES-1:0] node_sync,
    input logic [1:0][NODES-1:0][X_W-1:0] node_sym,
    input logic [1:0][NODES-1:0] node_hdr_par,
    input logic [1:0][NODES-1:0][2**Y_W-1:0][1:0] branch_kind,
    input logic [1:0][NODES-1:0][2**Y_W-1:0][VAL_W-1:0] branch_value,
    input logic [1:0][NODES-1:0][2**Y_W-1:0] branch_par,
    input logic [1:0][2**X_W-1:0][W_W-1:0] sym_weight,
    input logic [1:0][2**X_W-1:0] sym_weight_par,
    input logic [1:0][2**Y_W-1:0] yalpha,
    input logic [1:0] yalpha_par
);
  localparam int NODE_W = (NODES > 1) ? $clog2(NODES) : 1;
  localparam int IMAGE_W = 4 + X_W + (2 ** Y_W) * (3 + VAL_W) + (2 ** X_W) * (W_W + 1)
      + (2 ** Y_W) + 1;

  (* anyconst *) logic [NODE_W-1:0] probe_node;  // any node, fixed for the whole trace

  logic in_reset_q;
  logic active_q;
  logic walker_idle_q;
  logic [1:0][IMAGE_W-1:0] image;
  logic [1:0][IMAGE_W-1:0] image_q;

  for (genvar bank = 0; bank < 2; bank++) begin : g_image
    assign image[bank] = {
      node_used[bank][probe_node],
      node_sync[bank][probe_node],
      node_sym[bank][probe_node],
      node_hdr_par[bank][probe_node],
      branch_kind[bank][probe_node],
      branch_value[bank][probe_node],
      branch_par[bank][probe_node],
      sym_weight[bank],
      sym_weight_par[bank],
      yalpha[bank],
      yalpha_par[bank]
    };
  end

  always_ff @(posedge clk) begin
    in_reset_q <= !rst_n;
    active_q <= active_bank;
    walker_idle_q <= walker_idle;
    image_q <= image;
  end

  // No write reaches the active bank: neither the bank active before an edge nor the one active
  // after it changes at that edge (a flip and a write never land together).
  a_fv_active_bank_unchanged :
  assert property (@(posedge clk)
      !rst_n || in_reset_q || (image[active_bank] == image_q[active_bank]));
  a_fv_old_active_unchanged :
  assert property (@(posedge clk) !rst_n || in_reset_q || (image[active_q] == image_q[active_q]));

  // The pointer moves only at an edge where the walker was idle and not starting.
  a_fv_pointer_moves_idle :
  assert property (@(posedge clk)
      !rst_n || in_reset_q || (active_bank == active_q) || walker_idle_q);
endmodule

bind tree_bank tree_bank_props #(
    .X_W  (X_W),
    .Y_W  (Y_W),
    .NODES(NODES),
    .W_W  (W_W),
    .VAL_W(VAL_W)
) u_tree_bank_props (
    .clk(clk),
    .rst_n(rst_n),
    .active_bank(active_bank),
    .walker_idle(walk.walker_idle),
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

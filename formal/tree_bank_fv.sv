// tree_bank_fv: formal environment of tree_bank: every input free (any write, any swap request,
// any walker), the first cycle in reset. Bank isolation must hold whatever cmd_rx sends.
module tree_bank_fv #(
    parameter int X_W = 2,
    parameter int Y_W = 2,
    parameter int NODES = 32,
    parameter int W_W = 4,
    parameter int LABEL_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic wr_valid,
    input logic [2:0] wr_op,
    input logic wr_bank,
    input logic [$clog2(NODES)-1:0] wr_node,
    input logic [X_W-1:0] wr_sym,
    input logic wr_sync,
    input logic [Y_W-1:0] wr_resp,
    input logic [1:0] wr_kind,
    input logic [7:0] wr_value,
    input logic [W_W-1:0] wr_weight,
    input logic [2**Y_W-1:0] wr_yalpha,
    input logic swap_req,
    input logic walk_rd_bank,
    input logic [$clog2(NODES)-1:0] walk_rd_node,
    input logic [2**Y_W-1:0][$clog2(NODES)-1:0] walk_cand_node,
    input logic walker_idle,
    input logic bank_err,
    input logic val_rd_bank,
    input logic [$clog2(NODES)-1:0] val_rd_node,
    input logic set_valid,
    input logic set_bank,
    input logic set_pass
);
  localparam int NODE_W = $clog2(NODES);
  localparam int VAL_W = (NODE_W > LABEL_W) ? NODE_W : LABEL_W;

  ctl_bank_if #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W)
  ) ctl ();
  walk_bank_if #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W)
  ) walk ();
  val_bank_if #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W)
  ) val ();

  tree_bank #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl.bank),
      .walk (walk.bank),
      .val  (val.bank)
  );

  assign ctl.wr_valid = wr_valid;
  assign ctl.wr_op = wr_op;
  assign ctl.wr_bank = wr_bank;
  assign ctl.wr_node = wr_node;
  assign ctl.wr_sym = wr_sym;
  assign ctl.wr_sync = wr_sync;
  assign ctl.wr_resp = wr_resp;
  assign ctl.wr_kind = wr_kind;
  assign ctl.wr_value = VAL_W'(wr_value);
  assign ctl.wr_weight = wr_weight;
  assign ctl.wr_yalpha = wr_yalpha;
  assign ctl.swap_req = swap_req;
  assign walk.rd_bank = walk_rd_bank;
  assign walk.rd_node = walk_rd_node;
  assign walk.cand_node = walk_cand_node;
  assign walk.walker_idle = walker_idle;
  assign walk.bank_err = bank_err;
  assign val.rd_bank = val_rd_bank;
  assign val.rd_node = val_rd_node;
  assign val.set_valid = set_valid;
  assign val.set_bank = set_bank;
  assign val.set_pass = set_pass;

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end
endmodule

// validator_seen: the validator as the rest of twig_seq sees it, for equivalence proofs. cmd_rx
// reads the result fields only with done, tree_bank the flag write only with set_valid, and the
// READ fields only with rd_ack, so each field is masked by its strobe; the first cycle is reset.
module validator_seen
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
    localparam int NSYM = 2 ** X_W,
    localparam int SUM_W = $clog2(NODES * (2 ** W_W - 1) + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic start_active,
    input logic [SUM_W-1:0] budget,
    input logic rd_req,
    input logic rd_bank,
    input logic [NODE_W-1:0] rd_node,
    input logic [Y_W-1:0] rd_resp,
    input logic [X_W-1:0] rd_sym,
    input logic port_used,
    input logic [X_W-1:0] port_sym,
    input logic port_sync,
    input logic port_hdr_par,
    input logic [NRESP-1:0][1:0] port_kind,
    input logic [NRESP-1:0][VAL_W-1:0] port_value,
    input logic [NRESP-1:0] port_br_par,
    input logic [NSYM-1:0][W_W-1:0] port_weight,
    input logic [NSYM-1:0] port_weight_par,
    input logic [NRESP-1:0] port_yalpha,
    input logic port_yalpha_par,
    input logic active_bank,
    output logic port_bank,
    output logic [NODE_W-1:0] port_node,
    // {done, result fields, set_valid, set_bank, set_pass, rd_ack, READ fields}, each masked
    output logic [SUM_W+NODE_W+X_W+W_W+VAL_W+NRESP+19:0] seen
);
  ctl_val_if #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W)
  ) ctl ();
  val_bank_if #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W)
  ) bank ();

  // Formal-only initial value: the proof starts in reset and the outputs count from then on.
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  validator #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n && started),
      .ctl  (ctl.validator),
      .bank (bank.validator)
  );

  assign ctl.start = start;
  assign ctl.start_active = start_active;
  assign ctl.budget = budget;
  assign ctl.rd_req = rd_req;
  assign ctl.rd_bank = rd_bank;
  assign ctl.rd_node = rd_node;
  assign ctl.rd_resp = rd_resp;
  assign ctl.rd_sym = rd_sym;
  assign bank.rd_used = port_used;
  assign bank.rd_sym = port_sym;
  assign bank.rd_sync = port_sync;
  assign bank.rd_hdr_par = port_hdr_par;
  assign bank.rd_kind = port_kind;
  assign bank.rd_value = port_value;
  assign bank.rd_br_par = port_br_par;
  assign bank.rd_weight = port_weight;
  assign bank.rd_weight_par = port_weight_par;
  assign bank.rd_yalpha = port_yalpha;
  assign bank.rd_yalpha_par = port_yalpha_par;
  assign bank.active_bank = active_bank;

  logic done;
  logic [SUM_W+NODE_W+6:0] result_seen;
  logic set_valid;
  logic [1:0] set_seen;
  logic rd_ack;
  logic [X_W+W_W+VAL_W+NRESP+7:0] read_seen;

  assign done = started && ctl.done;
  assign result_seen = done ? {ctl.pass, ctl.bank, ctl.recheck, ctl.reason, ctl.node, ctl.weight} : '0;
  assign port_bank = started && bank.rd_bank;
  assign port_node = started ? bank.rd_node : '0;
  assign set_valid = started && bank.set_valid;
  assign set_seen = set_valid ? {bank.set_bank, bank.set_pass} : '0;
  assign rd_ack = started && ctl.rd_ack;
  assign read_seen = rd_ack ? {ctl.rd_used, ctl.rd_sync, ctl.rd_node_sym, ctl.rd_hdr_perr,
      ctl.rd_kind, ctl.rd_value, ctl.rd_br_perr, ctl.rd_weight, ctl.rd_weight_perr,
      ctl.rd_yalpha, ctl.rd_yalpha_perr} : '0;
  // Registered, so that no masking strobe is itself a port the proof cuts the design at.
  always_ff @(posedge clk) begin
    seen <= {done, result_seen, set_valid, set_seen, rd_ack, read_seen};
  end
endmodule

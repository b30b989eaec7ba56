// ctl_val_if: cmd_rx to validator. A start strobe with the bank operand and the budget in force,
// one done strobe per start with the result for the VALIDATE report, and the READ service: a
// request strobe for one node, branch slot and symbol of either bank, answered a cycle later.
interface ctl_val_if #(
    parameter int X_W = 2,
    parameter int Y_W = 2,
    parameter int NODES = 32,
    parameter int W_W = 4,
    parameter int LABEL_W = 5
);
  localparam int NODE_W = $clog2(NODES);
  localparam int VAL_W = (NODE_W > LABEL_W) ? NODE_W : LABEL_W;
  localparam int NRESP = 2 ** Y_W;
  localparam int SUM_W = $clog2(NODES * (2 ** W_W - 1) + 1);

  logic start;  // one-cycle strobe; sent only while the validator is idle
  logic start_active;  // with start: 1 checks the active bank, 0 the shadow bank
  logic [SUM_W-1:0] budget;  // budget register of cmd_rx, held during the pass
  logic done;  // one-cycle strobe, exactly one per start
  logic pass;
  logic bank;  // the bank checked
  logic recheck;  // the bank checked was the active bank
  logic [3:0] reason;  // VF_* code, VF_NONE on a pass
  logic [NODE_W-1:0] node;  // first faulty node, 0 on a pass
  logic [SUM_W-1:0] weight;  // heaviest root-to-leaf path weight (pass or OVER_BUDGET), else 0

  logic rd_req;  // one-cycle strobe; sent only while the validator is idle
  logic rd_bank;
  logic [NODE_W-1:0] rd_node;
  logic [Y_W-1:0] rd_resp;
  logic [X_W-1:0] rd_sym;
  logic rd_ack;  // one-cycle strobe in the cycle after rd_req; the fields below are registered
  logic rd_used;
  logic rd_sync;
  logic [X_W-1:0] rd_node_sym;
  logic rd_hdr_perr;
  logic [1:0] rd_kind;
  logic [VAL_W-1:0] rd_value;
  logic rd_br_perr;
  logic [W_W-1:0] rd_weight;
  logic rd_weight_perr;
  logic [NRESP-1:0] rd_yalpha;
  logic rd_yalpha_perr;

  modport ctl(
      output start,
      output start_active,
      output budget,
      input done,
      input pass,
      input bank,
      input recheck,
      input reason,
      input node,
      input weight,
      output rd_req,
      output rd_bank,
      output rd_node,
      output rd_resp,
      output rd_sym,
      input rd_ack,
      input rd_used,
      input rd_sync,
      input rd_node_sym,
      input rd_hdr_perr,
      input rd_kind,
      input rd_value,
      input rd_br_perr,
      input rd_weight,
      input rd_weight_perr,
      input rd_yalpha,
      input rd_yalpha_perr
  );

  modport validator(
      input start,
      input start_active,
      input budget,
      output done,
      output pass,
      output bank,
      output recheck,
      output reason,
      output node,
      output weight,
      input rd_req,
      input rd_bank,
      input rd_node,
      input rd_resp,
      input rd_sym,
      output rd_ack,
      output rd_used,
      output rd_sync,
      output rd_node_sym,
      output rd_hdr_perr,
      output rd_kind,
      output rd_value,
      output rd_br_perr,
      output rd_weight,
      output rd_weight_perr,
      output rd_yalpha,
      output rd_yalpha_perr
  );
endinterface

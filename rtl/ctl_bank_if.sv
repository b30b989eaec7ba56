// ctl_bank_if: cmd_rx to tree_bank. Shadow-bank writes (one strobe per command, no back-pressure),
// the swap request and its acknowledge, and the bank state cmd_rx needs for its checks and STATUS.
interface ctl_bank_if #(
    parameter int X_W = 2,
    parameter int Y_W = 2,
    parameter int NODES = 32,
    parameter int W_W = 4,
    parameter int LABEL_W = 5
);
  localparam int NODE_W = $clog2(NODES);
  localparam int VAL_W = (NODE_W > LABEL_W) ? NODE_W : LABEL_W;
  localparam int NRESP = 2 ** Y_W;

  logic wr_valid;  // one-cycle strobe: perform wr_op on wr_bank at this edge
  logic [2:0] wr_op;  // WROP_* code of twig_seq_pkg
  logic wr_bank;
  logic [NODE_W-1:0] wr_node;
  logic [X_W-1:0] wr_sym;  // WR_NODE symbol, SET_WEIGHT symbol
  logic wr_sync;  // WR_NODE sync flag
  logic [Y_W-1:0] wr_resp;  // WR_BRANCH branch index
  logic [1:0] wr_kind;  // WR_BRANCH kind
  logic [VAL_W-1:0] wr_value;  // WR_BRANCH child node or leaf label
  logic [W_W-1:0] wr_weight;  // SET_WEIGHT weight
  logic [NRESP-1:0] wr_yalpha;  // SET_YALPHA set
  logic swap_req;  // level, held until swap_ack
  logic swap_ack;  // the pointer flips at this edge (combinational from tree_bank)
  logic active_bank;  // registered pointer
  logic [1:0] validated;  // validated flag, indexed by bank

  modport ctl(
      output wr_valid,
      output wr_op,
      output wr_bank,
      output wr_node,
      output wr_sym,
      output wr_sync,
      output wr_resp,
      output wr_kind,
      output wr_value,
      output wr_weight,
      output wr_yalpha,
      output swap_req,
      input swap_ack,
      input active_bank,
      input validated
  );

  modport bank(
      input wr_valid,
      input wr_op,
      input wr_bank,
      input wr_node,
      input wr_sym,
      input wr_sync,
      input wr_resp,
      input wr_kind,
      input wr_value,
      input wr_weight,
      input wr_yalpha,
      input swap_req,
      output swap_ack,
      output active_bank,
      output validated
  );
endinterface

// walk_bank_if: walker to tree_bank. Combinational read port on the bank the walker latched at
// experiment start, plus the handshake that lets a pending swap happen only between experiments.
interface walk_bank_if #(
    parameter int X_W = 2,
    parameter int Y_W = 2,
    parameter int NODES = 32,
    parameter int W_W = 4,
    parameter int LABEL_W = 5
);
  localparam int NODE_W = $clog2(NODES);
  localparam int VAL_W = (NODE_W > LABEL_W) ? NODE_W : LABEL_W;
  localparam int NRESP = 2 ** Y_W;
  localparam int NSYM = 2 ** X_W;

  logic rd_bank;  // the walker's latched bank
  logic [NODE_W-1:0] rd_node;
  logic rd_used;
  logic [X_W-1:0] rd_sym;
  logic rd_sync;
  logic [NRESP-1:0][1:0] rd_kind;
  logic [NRESP-1:0][VAL_W-1:0] rd_value;
  logic [NSYM-1:0][W_W-1:0] rd_weight;  // symbol weights of rd_bank
  logic [NRESP-1:0] rd_yalpha;  // output alphabet of rd_bank
  logic active_bank;  // registered pointer, latched by the walker at experiment start
  logic swap_pending;  // a swap waits: the walker must not start an experiment this cycle
  logic walker_idle;  // between experiments, at the root, no verdict held

  modport walker(
      output rd_bank,
      output rd_node,
      input rd_used,
      input rd_sym,
      input rd_sync,
      input rd_kind,
      input rd_value,
      input rd_weight,
      input rd_yalpha,
      input active_bank,
      input swap_pending,
      output walker_idle
  );

  modport bank(
      input rd_bank,
      input rd_node,
      output rd_used,
      output rd_sym,
      output rd_sync,
      output rd_kind,
      output rd_value,
      output rd_weight,
      output rd_yalpha,
      output active_bank,
      output swap_pending,
      input walker_idle
  );
endinterface

// val_bank_if: validator to tree_bank. Combinational read port on the shadow bank and the
// strobe that writes the shadow bank's validated flag with the result of a pass.
interface val_bank_if #(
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

  logic [NODE_W-1:0] rd_node;
  logic rd_used;
  logic [X_W-1:0] rd_sym;
  logic rd_sync;
  logic [NRESP-1:0][1:0] rd_kind;
  logic [NRESP-1:0][VAL_W-1:0] rd_value;
  logic [NSYM-1:0][W_W-1:0] rd_weight;  // symbol weights of the shadow bank
  logic set_valid;  // one-cycle strobe at the end of a pass
  logic set_pass;  // value written to the shadow bank's validated flag

  modport validator(
      output rd_node,
      input rd_used,
      input rd_sym,
      input rd_sync,
      input rd_kind,
      input rd_value,
      input rd_weight,
      output set_valid,
      output set_pass
  );

  modport bank(
      input rd_node,
      output rd_used,
      output rd_sym,
      output rd_sync,
      output rd_kind,
      output rd_value,
      output rd_weight,
      input set_valid,
      input set_pass
  );
endinterface

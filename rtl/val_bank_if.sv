// val_bank_if: validator to tree_bank. Combinational read port on either bank, with the stored
// parity bits, and the strobe that reports a pass or fail on the bank read to its validated flag.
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

  logic rd_bank;  // bank read: the bank under check, or the bank a READ names
  logic [NODE_W-1:0] rd_node;
  logic rd_used;
  logic [X_W-1:0] rd_sym;
  logic rd_sync;
  logic rd_hdr_par;  // even parity of {used, sync, sym}
  logic [NRESP-1:0][1:0] rd_kind;
  logic [NRESP-1:0][VAL_W-1:0] rd_value;
  logic [NRESP-1:0] rd_br_par;  // even parity of each {kind, value}
  logic [NSYM-1:0][W_W-1:0] rd_weight;
  logic [NSYM-1:0] rd_weight_par;
  logic [NRESP-1:0] rd_yalpha;
  logic rd_yalpha_par;
  logic active_bank;  // registered pointer: VALIDATE resolves shadow or active from it at start
  logic set_valid;  // one-cycle strobe at the end of a pass
  logic set_bank;  // the bank the pass checked
  logic set_pass;  // pass sets the flag (shadow bank only), fail clears it

  modport validator(
      output rd_bank,
      output rd_node,
      input rd_used,
      input rd_sym,
      input rd_sync,
      input rd_hdr_par,
      input rd_kind,
      input rd_value,
      input rd_br_par,
      input rd_weight,
      input rd_weight_par,
      input rd_yalpha,
      input rd_yalpha_par,
      input active_bank,
      output set_valid,
      output set_bank,
      output set_pass
  );

  modport bank(
      input rd_bank,
      input rd_node,
      output rd_used,
      output rd_sym,
      output rd_sync,
      output rd_hdr_par,
      output rd_kind,
      output rd_value,
      output rd_br_par,
      output rd_weight,
      output rd_weight_par,
      output rd_yalpha,
      output rd_yalpha_par,
      output active_bank,
      input set_valid,
      input set_bank,
      input set_pass
  );
endinterface

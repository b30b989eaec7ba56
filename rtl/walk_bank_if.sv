// walk_bank_if: walker to tree_bank. Combinational main read port on the bank the walker latched
// at experiment start and 2^Y_W candidate header ports on the same bank (successor prefetch), all
// with the stored parity bits, plus the swap handshake and the bank-error strobe.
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
  logic rd_hdr_par;  // even parity of {used, sync, sym}
  logic [NRESP-1:0][1:0] rd_kind;
  logic [NRESP-1:0][VAL_W-1:0] rd_value;
  logic [NRESP-1:0] rd_br_par;  // even parity of each {kind, value}
  logic [NSYM-1:0][W_W-1:0] rd_weight;  // symbol weights of rd_bank
  logic [NSYM-1:0] rd_weight_par;
  logic [NRESP-1:0] rd_yalpha;  // output alphabet of rd_bank
  logic rd_yalpha_par;
  // Candidate header ports: port y returns the header of the node cand_node[y] on rd_bank.
  logic [NRESP-1:0][NODE_W-1:0] cand_node;
  logic [NRESP-1:0] cand_used;
  logic [NRESP-1:0] cand_sync;
  logic [NRESP-1:0][X_W-1:0] cand_sym;
  logic [NRESP-1:0] cand_hdr_par;  // even parity of {used, sync, sym} of each named node
  logic active_bank;  // registered pointer, latched by the walker at experiment start
  logic active_validated;  // validated flag of the active bank: experiments start only on it
  logic swap_pending;  // a swap waits: the walker must not start an experiment this cycle
  logic walker_idle;  // between experiments, at the root, no verdict held
  logic bank_err;  // one-cycle strobe: a parity error was found, clear rd_bank's validated flag

  modport walker(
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
      output cand_node,
      input cand_used,
      input cand_sync,
      input cand_sym,
      input cand_hdr_par,
      input active_bank,
      input active_validated,
      input swap_pending,
      output walker_idle,
      output bank_err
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
      input cand_node,
      output cand_used,
      output cand_sync,
      output cand_sym,
      output cand_hdr_par,
      output active_bank,
      output active_validated,
      output swap_pending,
      input walker_idle,
      input bank_err
  );
endinterface

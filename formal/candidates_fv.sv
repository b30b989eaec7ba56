// candidates_fv: the formal checker of the walker's candidate registers, bound into the walker in
// the walker_fv environment (every bank port free, so any stored bits and any upset of a bank
// entry after its read); one clocked expression each, their twins in tb/chk/walker_chk.sv.
module candidates_fv
  import twig_seq_pkg::*;
#(
    parameter int X_W = 2,
    parameter int Y_W = 2,
    parameter int NODES = 32,
    parameter int W_W = 4,
    parameter int LABEL_W = 5,
    localparam int NSYM = 2 ** X_W,
    localparam int NODE_W = $clog2(NODES),
    localparam int VAL_W = (NODE_W > LABEL_W) ? NODE_W : LABEL_W,
    localparam int NRESP = 2 ** Y_W,
    localparam int CAND_W = 2 + VAL_W + 1 + 1 + X_W + 1  // kind, value, par, used, sync, x, hpar
) (
    input logic clk,
    input logic rst_n,
    input logic x_valid,
    input logic [Y_W-1:0] y_data,
    input logic wait_x,
    input logic wait_y,
    input logic start,
    input logic resp_accept,
    input logic in_verdict,
    input logic [31:0] verdict_data,
    input logic [NRESP-1:0][1:0] rd_kind,
    input logic [NRESP-1:0][VAL_W-1:0] rd_value,
    input logic [NRESP-1:0] rd_br_par,
    input logic [NRESP-1:0] port_used,
    input logic [NRESP-1:0] port_sync,
    input logic [NRESP-1:0][X_W-1:0] port_sym,
    input logic [NRESP-1:0] port_hdr_par,
    input logic sync_now,
    input logic [NRESP-1:0][1:0] cand_kind,
    input logic [NRESP-1:0][VAL_W-1:0] cand_value,
    input logic [NRESP-1:0] cand_br_par,
    input logic [NRESP-1:0] cand_used,
    input logic [NRESP-1:0] cand_sync,
    input logic [NRESP-1:0][X_W-1:0] cand_sym,
    input logic [NRESP-1:0] cand_hdr_par,
    input logic [NSYM-1:0][W_W-1:0] wcopy,
    input logic [NSYM-1:0] wcopy_par,
    input logic [NRESP-1:0] ycopy,
    input logic ycopy_par
);
  // The entry cycle is the first cycle x is valid at a node (x is low between steps); what the
  // ports returned then is kept here (cap_q) until the next entry, and every later cycle of the
  // wait compares the candidate registers with it.
  logic x_valid_q;
  logic cap_valid_q;
  logic entry;
  logic [NRESP-1:0][CAND_W-1:0] port_now;
  logic [NRESP-1:0][CAND_W-1:0] cand_now;
  logic [NRESP-1:0][CAND_W-1:0] cap_q;
  logic sel_fault;
  logic sel_fault_q;
  logic copies_bad;

  always_comb begin
    copies_bad = ^{ycopy, ycopy_par};
    for (int sym = 0; sym < NSYM; sym++) copies_bad = copies_bad || (^{wcopy[sym], wcopy_par[sym]});
  end

  assign entry = x_valid && !x_valid_q;

  always_comb begin
    for (int resp = 0; resp < NRESP; resp++) begin
      port_now[resp] = {
        sync_now ? rd_kind[0] : rd_kind[resp],
        sync_now ? rd_value[0] : rd_value[resp],
        sync_now ? rd_br_par[0] : rd_br_par[resp],
        port_used[resp],
        port_sync[resp],
        port_sym[resp],
        port_hdr_par[resp]
      };
      cand_now[resp] = {
        cand_kind[resp],
        cand_value[resp],
        cand_br_par[resp],
        cand_used[resp],
        cand_sync[resp],
        cand_sym[resp],
        cand_hdr_par[resp]
      };
    end
  end

  // The selected candidate fails its slot parity, the response legal and the copies good.
  assign sel_fault = resp_accept && ycopy[y_data] && !copies_bad &&
      (^{cand_kind[y_data], cand_value[y_data], cand_br_par[y_data]});

  always_ff @(posedge clk) begin
    x_valid_q   <= rst_n && x_valid;
    sel_fault_q <= rst_n && sel_fault;
    if (!rst_n || start) begin
      cap_valid_q <= 1'b0;
    end else if (entry) begin
      cap_valid_q <= 1'b1;
    end
    if (entry) begin
      cap_q <= port_now;
    end
  end

  // Each candidate register equals the bank entry it was read from (slot and named header),
  // from the cycle after the entry cycle up to and including the response-accept cycle.
  for (genvar resp = 0; resp < NRESP; resp++) begin : g_cand
    a_fv_cand_as_read :
    assert property (@(posedge clk)
        !rst_n || !cap_valid_q || entry || !(wait_x || wait_y) || (cand_now[resp] == cap_q[resp]));
  end

  // A selected candidate whose slot fails parity ends the experiment in BANK_ERROR.
  a_fv_cand_fault_bank_error :
  assert property (@(posedge clk)
      !rst_n || !sel_fault_q || (in_verdict && (verdict_data[29:27] == ST_BANK_ERROR)));
endmodule

bind walker candidates_fv #(
    .X_W(X_W),
    .Y_W(Y_W),
    .NODES(NODES),
    .W_W(W_W),
    .LABEL_W(LABEL_W)
) u_candidates_fv (
    .clk(clk),
    .rst_n(rst_n),
    .x_valid(x_valid),
    .y_data(y_data),
    .wait_x(state == S_WAIT_X),
    .wait_y(state == S_WAIT_Y),
    .start(start),
    .resp_accept(resp_accept),
    .in_verdict(state == S_VERDICT),
    .verdict_data(verdict.data),
    .rd_kind(bank.rd_kind),
    .rd_value(bank.rd_value),
    .rd_br_par(bank.rd_br_par),
    .port_used(bank.cand_used),
    .port_sync(bank.cand_sync),
    .port_sym(bank.cand_sym),
    .port_hdr_par(bank.cand_hdr_par),
    .sync_now(hdr_sync),
    .cand_kind(cand_kind),
    .cand_value(cand_value),
    .cand_br_par(cand_br_par),
    .cand_used(cand_used),
    .cand_sync(cand_sync),
    .cand_sym(cand_sym),
    .cand_hdr_par(cand_hdr_par),
    .wcopy(wcopy),
    .wcopy_par(wcopy_par),
    .ycopy(ycopy),
    .ycopy_par(ycopy_par)
);

// tree_bank: the two flop banks (A and B) holding experiment trees, and the active-bank pointer.
// One write port into the shadow bank, combinational read ports for the walker (main port and its
// candidate header ports) and the validator with the stored parity bits, and the swap that makes
// the shadow bank active between experiments (doc/spec.rst, "Storage" and "Units", tree_bank).
module tree_bank
  import twig_seq_pkg::*;
#(
    parameter int X_W = 2,
    parameter int Y_W = 2,
    parameter int NODES = 32,
    parameter int W_W = 4,
    parameter int LABEL_W = 5
) (
    input logic clk,
    input logic rst_n,
    ctl_bank_if.bank ctl,
    walk_bank_if.bank walk,
    val_bank_if.bank val
);
  localparam int NODE_W = $clog2(NODES);
  localparam int VAL_W = (NODE_W > LABEL_W) ? NODE_W : LABEL_W;
  localparam int NRESP = 2 ** Y_W;
  localparam int NSYM = 2 ** X_W;
  localparam int NBANKS = 2;

  // ---------------------------------------------------------------- storage
  // Reset state: the pointer and everything CLEAR empties. Node headers, weights and the alphabet
  // are cleared with their parity bits, so each of them is checkable from reset on.
  logic [NBANKS-1:0][NODES-1:0] node_used;
  logic [NBANKS-1:0][NODES-1:0] node_sync;
  logic [NBANKS-1:0][NODES-1:0][X_W-1:0] node_sym;
  logic [NBANKS-1:0][NODES-1:0] node_hdr_par;  // even parity of {used, sync, sym}
  logic [NBANKS-1:0][NSYM-1:0][W_W-1:0] sym_weight;
  logic [NBANKS-1:0][NSYM-1:0] sym_weight_par;
  logic [NBANKS-1:0][NRESP-1:0] yalpha;
  logic [NBANKS-1:0] yalpha_par;
  logic [NBANKS-1:0] validated;
  logic active_bank;

  // Branch slots: not reset, as nothing reads the branches of a node that is not used, and
  // WR_NODE rewrites every slot of its node (NONE, value 0, parity 0) as it marks it used.
  logic [NBANKS-1:0][NODES-1:0][NRESP-1:0][1:0] branch_kind;
  logic [NBANKS-1:0][NODES-1:0][NRESP-1:0][VAL_W-1:0] branch_value;
  logic [NBANKS-1:0][NODES-1:0][NRESP-1:0] branch_par;  // even parity of {kind, value}

  // ---------------------------------------------------------------- write port and swap
  logic shadow_bank;
  logic wr_accept;
  logic swap_take;
  logic [VAL_W-1:0] wr_branch_value;

  assign shadow_bank = ~active_bank;

  // The pointer flips only between experiments; the walker does not start while swap_pending is
  // high, so the flip and the walker's latch of the pointer never share an edge.
  assign swap_take = ctl.swap_req && walk.walker_idle;

  // The bank refuses a write naming the active bank on its own, so bank isolation does not rest on
  // the command decoder's check alone. A write at the edge of a flip is refused too: it would
  // otherwise land in the bank that becomes active at that very edge.
  assign wr_accept = ctl.wr_valid && (ctl.wr_bank != active_bank) && !swap_take;

  // A NONE branch stores value 0, so its slot reads the same whatever the command carried.
  assign wr_branch_value = (ctl.wr_kind == KIND_NONE) ? '0 : ctl.wr_value;

  // Parity is computed from the write data alone, so no write reads the bank first.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_bank <= BANK_A;
      node_used <= '0;
      node_sync <= '0;
      node_sym <= '0;
      node_hdr_par <= '0;
      sym_weight <= '0;
      sym_weight_par <= '0;
      yalpha <= '0;
      yalpha_par <= '0;
      validated <= '0;
    end else begin
      if (swap_take) begin
        active_bank <= ~active_bank;
      end
      // A fail clears the flag of the bank the validator read. A pass sets it only on the shadow
      // bank before any flip at this edge, so a re-check of the active bank can never validate it.
      if (val.set_valid) begin
        if (!val.set_pass) begin
          validated[val.set_bank] <= 1'b0;
        end else if (val.set_bank == shadow_bank) begin
          validated[val.set_bank] <= 1'b1;
        end
      end
      // Placed after the validator's update so a parity error found by the walker at the same
      // edge wins over a pass.
      if (walk.bank_err) begin
        validated[walk.rd_bank] <= 1'b0;
      end
      if (wr_accept) begin
        // Any change of a bank's contents voids its validation, also over a pass at this edge:
        // the pass did not see the written value.
        validated[ctl.wr_bank] <= 1'b0;
        case (ctl.wr_op)
          WROP_CLEAR: begin
            node_used[ctl.wr_bank] <= '0;
            node_sync[ctl.wr_bank] <= '0;
            node_sym[ctl.wr_bank] <= '0;
            node_hdr_par[ctl.wr_bank] <= '0;
            sym_weight[ctl.wr_bank] <= '0;
            sym_weight_par[ctl.wr_bank] <= '0;
            yalpha[ctl.wr_bank] <= '0;
            yalpha_par[ctl.wr_bank] <= 1'b0;
          end
          WROP_WEIGHT: begin
            sym_weight[ctl.wr_bank][ctl.wr_sym] <= ctl.wr_weight;
            sym_weight_par[ctl.wr_bank][ctl.wr_sym] <= ^ctl.wr_weight;
          end
          WROP_YALPHA: begin
            yalpha[ctl.wr_bank] <= ctl.wr_yalpha;
            yalpha_par[ctl.wr_bank] <= ^ctl.wr_yalpha;
          end
          WROP_NODE: begin
            node_used[ctl.wr_bank][ctl.wr_node] <= 1'b1;
            node_sync[ctl.wr_bank][ctl.wr_node] <= ctl.wr_sync;
            node_sym[ctl.wr_bank][ctl.wr_node] <= ctl.wr_sym;
            node_hdr_par[ctl.wr_bank][ctl.wr_node] <= ^{1'b1, ctl.wr_sync, ctl.wr_sym};
          end
          default: begin
            // WROP_BRANCH writes a branch slot only; other codes are not issued by cmd_rx.
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_accept) begin
      case (ctl.wr_op)
        WROP_NODE: begin
          branch_kind[ctl.wr_bank][ctl.wr_node]  <= {NRESP{KIND_NONE}};
          branch_value[ctl.wr_bank][ctl.wr_node] <= '0;
          branch_par[ctl.wr_bank][ctl.wr_node]   <= '0;
        end
        WROP_BRANCH: begin
          branch_kind[ctl.wr_bank][ctl.wr_node][ctl.wr_resp]  <= ctl.wr_kind;
          branch_value[ctl.wr_bank][ctl.wr_node][ctl.wr_resp] <= wr_branch_value;
          branch_par[ctl.wr_bank][ctl.wr_node][ctl.wr_resp]   <= ^{ctl.wr_kind, wr_branch_value};
        end
        default: begin
          // CLEAR, WEIGHT and YALPHA touch no branch slot.
        end
      endcase
    end
  end

  assign ctl.swap_ack = swap_take;
  assign ctl.active_bank = active_bank;
  assign ctl.validated = validated;

  assign walk.active_bank = active_bank;
  assign walk.active_validated = validated[active_bank];
  assign walk.swap_pending = ctl.swap_req;

  assign val.active_bank = active_bank;

  // ---------------------------------------------------------------- read ports
  // Plain multiplexers on the flop arrays, returning the stored bits and parity bits as they are:
  // the readers check parity. The walker reads the bank it latched at experiment start, the
  // validator the bank it names (the bank under check, or the bank of a READ).
  // The walker's ports select the node within each bank first and the bank last: the bank
  // select then drives one 2:1 multiplexer per bit returned instead of every leaf of the node
  // trees, which keeps it off the walker's start and entry cycle paths.
  assign walk.rd_used = walk.rd_bank ? node_used[BANK_B][walk.rd_node] :
      node_used[BANK_A][walk.rd_node];
  assign walk.rd_sync = walk.rd_bank ? node_sync[BANK_B][walk.rd_node] :
      node_sync[BANK_A][walk.rd_node];
  assign walk.rd_sym = walk.rd_bank ? node_sym[BANK_B][walk.rd_node] :
      node_sym[BANK_A][walk.rd_node];
  assign walk.rd_hdr_par = walk.rd_bank ? node_hdr_par[BANK_B][walk.rd_node] :
      node_hdr_par[BANK_A][walk.rd_node];
  assign walk.rd_kind = walk.rd_bank ? branch_kind[BANK_B][walk.rd_node] :
      branch_kind[BANK_A][walk.rd_node];
  assign walk.rd_value = walk.rd_bank ? branch_value[BANK_B][walk.rd_node] :
      branch_value[BANK_A][walk.rd_node];
  assign walk.rd_br_par = walk.rd_bank ? branch_par[BANK_B][walk.rd_node] :
      branch_par[BANK_A][walk.rd_node];
  assign walk.rd_weight = sym_weight[walk.rd_bank];
  assign walk.rd_weight_par = sym_weight_par[walk.rd_bank];
  assign walk.rd_yalpha = yalpha[walk.rd_bank];
  assign walk.rd_yalpha_par = yalpha_par[walk.rd_bank];

  // Candidate header ports (the walker's successor prefetch): port y returns the header of the
  // node cand_node[y] names, on the walker's bank. When NODES is not a power of two a name can lie
  // beyond the table (a CHILD value the walker's own range check rejects); such a port returns
  // an all-zero header rather than an out-of-range select.
  for (genvar resp = 0; resp < NRESP; resp++) begin : g_cand_port
    logic cand_used_a;
    logic cand_used_b;
    logic cand_sync_a;
    logic cand_sync_b;
    logic [X_W-1:0] cand_sym_a;
    logic [X_W-1:0] cand_sym_b;
    logic cand_par_a;
    logic cand_par_b;
    if (NODES == 2 ** NODE_W) begin : g_full_table
      assign cand_used_a = node_used[BANK_A][walk.cand_node[resp]];
      assign cand_used_b = node_used[BANK_B][walk.cand_node[resp]];
      assign cand_sync_a = node_sync[BANK_A][walk.cand_node[resp]];
      assign cand_sync_b = node_sync[BANK_B][walk.cand_node[resp]];
      assign cand_sym_a  = node_sym[BANK_A][walk.cand_node[resp]];
      assign cand_sym_b  = node_sym[BANK_B][walk.cand_node[resp]];
      assign cand_par_a  = node_hdr_par[BANK_A][walk.cand_node[resp]];
      assign cand_par_b  = node_hdr_par[BANK_B][walk.cand_node[resp]];
    end else begin : g_part_table
      localparam logic [NODE_W-1:0] LAST_NODE = NODE_W'(NODES - 1);
      logic in_table;
      assign in_table = (walk.cand_node[resp] <= LAST_NODE);
      assign cand_used_a = in_table && node_used[BANK_A][walk.cand_node[resp]];
      assign cand_used_b = in_table && node_used[BANK_B][walk.cand_node[resp]];
      assign cand_sync_a = in_table && node_sync[BANK_A][walk.cand_node[resp]];
      assign cand_sync_b = in_table && node_sync[BANK_B][walk.cand_node[resp]];
      assign cand_sym_a = in_table ? node_sym[BANK_A][walk.cand_node[resp]] : '0;
      assign cand_sym_b = in_table ? node_sym[BANK_B][walk.cand_node[resp]] : '0;
      assign cand_par_a = in_table && node_hdr_par[BANK_A][walk.cand_node[resp]];
      assign cand_par_b = in_table && node_hdr_par[BANK_B][walk.cand_node[resp]];
    end
    assign walk.cand_used[resp] = walk.rd_bank ? cand_used_b : cand_used_a;
    assign walk.cand_sync[resp] = walk.rd_bank ? cand_sync_b : cand_sync_a;
    assign walk.cand_sym[resp] = walk.rd_bank ? cand_sym_b : cand_sym_a;
    assign walk.cand_hdr_par[resp] = walk.rd_bank ? cand_par_b : cand_par_a;
  end

  assign val.rd_used = node_used[val.rd_bank][val.rd_node];
  assign val.rd_sync = node_sync[val.rd_bank][val.rd_node];
  assign val.rd_sym = node_sym[val.rd_bank][val.rd_node];
  assign val.rd_hdr_par = node_hdr_par[val.rd_bank][val.rd_node];
  assign val.rd_kind = branch_kind[val.rd_bank][val.rd_node];
  assign val.rd_value = branch_value[val.rd_bank][val.rd_node];
  assign val.rd_br_par = branch_par[val.rd_bank][val.rd_node];
  assign val.rd_weight = sym_weight[val.rd_bank];
  assign val.rd_weight_par = sym_weight_par[val.rd_bank];
  assign val.rd_yalpha = yalpha[val.rd_bank];
  assign val.rd_yalpha_par = yalpha_par[val.rd_bank];

endmodule

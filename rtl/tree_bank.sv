// tree_bank: the two flop banks (A and B) holding experiment trees, and the active-bank pointer.
// One write port into the shadow bank, combinational read ports for the walker and the validator,
// and the swap that makes the shadow bank active between experiments (doc/spec.rst, "Storage").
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
  // Reset state: the pointer and everything CLEAR empties, which decides whether a node or a
  // symbol exists at all.
  logic [NBANKS-1:0][NODES-1:0] node_used;
  logic [NBANKS-1:0][NSYM-1:0][W_W-1:0] sym_weight;
  logic [NBANKS-1:0][NRESP-1:0] yalpha;
  logic [NBANKS-1:0] validated;
  logic active_bank;

  // Node payload: not reset, as nothing reads a node that is not used. WR_NODE sets the branch
  // kinds, so a node becomes used only together with defined branches.
  logic [NBANKS-1:0][NODES-1:0][X_W-1:0] node_sym;
  logic [NBANKS-1:0][NODES-1:0] node_sync;
  logic [NBANKS-1:0][NODES-1:0][NRESP-1:0][1:0] branch_kind;
  logic [NBANKS-1:0][NODES-1:0][NRESP-1:0][VAL_W-1:0] branch_value;

  // ---------------------------------------------------------------- write port and swap
  logic shadow_bank;
  logic wr_accept;
  logic swap_take;

  assign shadow_bank = ~active_bank;

  // The bank refuses a write naming the active bank on its own, so bank isolation does not rest on
  // the command decoder's check alone.
  assign wr_accept   = ctl.wr_valid && (ctl.wr_bank != active_bank);

  // The pointer flips only between experiments; the walker does not start while swap_pending is
  // high, so the flip and the walker's latch of the pointer never share an edge.
  assign swap_take   = ctl.swap_req && walk.walker_idle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_bank <= BANK_A;
      node_used <= '0;
      sym_weight <= '0;
      yalpha <= '0;
      validated <= '0;
    end else begin
      if (swap_take) begin
        active_bank <= ~active_bank;
      end
      // The validator's verdict lands on the bank it read, the shadow bank before any flip at this
      // edge. The flag then travels with its bank, so a second SWAP rolls back.
      if (val.set_valid) begin
        validated[shadow_bank] <= val.set_pass;
      end
      if (wr_accept) begin
        // Any change of a bank's contents voids its validation. Placed after the validator's
        // update so a write at the same edge wins: the pass did not see the written value.
        validated[ctl.wr_bank] <= 1'b0;
        case (ctl.wr_op)
          WROP_CLEAR: begin
            node_used[ctl.wr_bank]  <= '0;
            sym_weight[ctl.wr_bank] <= '0;
            yalpha[ctl.wr_bank]     <= '0;
          end
          WROP_WEIGHT: begin
            sym_weight[ctl.wr_bank][ctl.wr_sym] <= ctl.wr_weight;
          end
          WROP_YALPHA: begin
            yalpha[ctl.wr_bank] <= ctl.wr_yalpha;
          end
          WROP_NODE: begin
            node_used[ctl.wr_bank][ctl.wr_node] <= 1'b1;
          end
          default: begin
            // WROP_BRANCH writes payload only; other codes are not issued by cmd_rx.
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_accept) begin
      case (ctl.wr_op)
        WROP_NODE: begin
          node_sym[ctl.wr_bank][ctl.wr_node]    <= ctl.wr_sym;
          node_sync[ctl.wr_bank][ctl.wr_node]   <= ctl.wr_sync;
          branch_kind[ctl.wr_bank][ctl.wr_node] <= {NRESP{KIND_NONE}};
        end
        WROP_BRANCH: begin
          branch_kind[ctl.wr_bank][ctl.wr_node][ctl.wr_resp]  <= ctl.wr_kind;
          branch_value[ctl.wr_bank][ctl.wr_node][ctl.wr_resp] <= ctl.wr_value;
        end
        default: begin
          // CLEAR, WEIGHT and YALPHA touch no node payload.
        end
      endcase
    end
  end

  assign ctl.swap_ack = swap_take;
  assign ctl.active_bank = active_bank;
  assign ctl.validated = validated;

  assign walk.active_bank = active_bank;
  assign walk.swap_pending = ctl.swap_req;

  // ---------------------------------------------------------------- read ports
  // The walker reads the bank it latched at experiment start; the validator always reads the
  // shadow bank. Both are plain multiplexers on the flop arrays.
  assign walk.rd_used = node_used[walk.rd_bank][walk.rd_node];
  assign walk.rd_sym = node_sym[walk.rd_bank][walk.rd_node];
  assign walk.rd_sync = node_sync[walk.rd_bank][walk.rd_node];
  assign walk.rd_kind = branch_kind[walk.rd_bank][walk.rd_node];
  assign walk.rd_value = branch_value[walk.rd_bank][walk.rd_node];
  assign walk.rd_weight = sym_weight[walk.rd_bank];
  assign walk.rd_yalpha = yalpha[walk.rd_bank];

  assign val.rd_used = node_used[shadow_bank][val.rd_node];
  assign val.rd_sym = node_sym[shadow_bank][val.rd_node];
  assign val.rd_sync = node_sync[shadow_bank][val.rd_node];
  assign val.rd_kind = branch_kind[shadow_bank][val.rd_node];
  assign val.rd_value = branch_value[shadow_bank][val.rd_node];
  assign val.rd_weight = sym_weight[shadow_bank];

endmodule

// validator: checks one bank (the shadow, or the active bank for an in-field re-check) on VALIDATE
// in one downward pass, one node per cycle, checking parity and computing the heaviest path weight
// below every node on the way (doc/spec.rst, "validator"). Between passes it serves READ requests.
module validator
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
    ctl_val_if.validator ctl,
    val_bank_if.validator bank
);
  localparam int NODE_W = $clog2(NODES);
  localparam int VAL_W = (NODE_W > LABEL_W) ? NODE_W : LABEL_W;
  localparam int NRESP = 2 ** Y_W;
  localparam int NSYM = 2 ** X_W;
  localparam int SUM_W = $clog2(NODES * (2 ** W_W - 1) + 1);
  localparam logic [NODE_W-1:0] LAST_NODE = NODE_W'(NODES - 1);

  // Pipeline, one node per stage per cycle:
  //   fetch   read the node's entry from the bank (fetch_node), register it;
  //   look-up check symbol and children, look up the stored path weight of each child;
  //   max     the heaviest child path;
  //   sum     own weight plus the heaviest child, store it;
  //   budget  the root's heaviest path against the budget.
  // A node's children all have larger indices. A sum is stored one cycle after its sum stage,
  // from last_sum, so the adder drives one register. When a node is looked up, every child at
  // least four above it is stored; the three nodes just above it are not yet: the one just above
  // is in the max stage, the one two above in the sum stage, the one three above in last_sum
  // (being stored). The look-up flags a branch naming any of them, and the registered sums stand
  // in for it: last_sum for the node two above and prev_sum for the node three above in the max
  // stage, last_sum for the node just above in the sum stage. No stage chains a maximum into an
  // add or a compare of another. Faults are found in the look-up stage, in pass order; only the
  // budget check waits for the sum. A full pass gives done NODES+4 cycles after start. The symbol
  // weights and the output alphabet are checked in the cycle of start, ahead of every node.

  typedef enum logic [1:0] {
    S_IDLE,
    S_SCAN,
    S_DONE
  } val_state_t;

  val_state_t state;

  // ---------------------------------------------------------------- bank operand and read port
  // The bank under check is resolved from the pointer in the cycle of start and held for the
  // pass; while idle the port follows a READ request, and otherwise rests on the bank a start
  // would pick, so the first entry and the tables are read in the cycle of start.
  logic start_bank;
  logic check_bank;
  logic recheck;
  logic serve_read;

  assign start_bank = ctl.start_active ? bank.active_bank : !bank.active_bank;
  assign serve_read = (state == S_IDLE) && ctl.rd_req;

  // fetch_node rests at NODES-1 while idle, so the first entry is fetched in the cycle of start.
  logic [NODE_W-1:0] fetch_node;
  logic fetch;
  logic [X_W-1:0] fetch_sym;

  always_comb begin
    if (serve_read) begin
      bank.rd_bank = ctl.rd_bank;
      bank.rd_node = ctl.rd_node;
    end else if (state == S_IDLE) begin
      bank.rd_bank = start_bank;
      bank.rd_node = fetch_node;
    end else begin
      bank.rd_bank = check_bank;
      bank.rd_node = fetch_node;
    end
  end

  // ---------------------------------------------------------------- parity of the port
  // Even parity: a good item's bits and its parity bit XOR to 0.
  logic hdr_perr;
  logic [NRESP-1:0] slot_perr;
  logic [NSYM-1:0] weight_perr;
  logic yalpha_perr;
  logic table_perr;

  always_comb begin
    hdr_perr = ^{bank.rd_used, bank.rd_sync, bank.rd_sym, bank.rd_hdr_par};
    for (int br = 0; br < NRESP; br++) begin
      slot_perr[br] = ^{bank.rd_kind[br], bank.rd_value[br], bank.rd_br_par[br]};
    end
    for (int sym = 0; sym < NSYM; sym++) begin
      weight_perr[sym] = ^{bank.rd_weight[sym], bank.rd_weight_par[sym]};
    end
    yalpha_perr = ^{bank.rd_yalpha, bank.rd_yalpha_par};
    table_perr  = |weight_perr || yalpha_perr;
  end

  // Look-up stage registers: the entry fetched in the previous cycle.
  logic lk_valid;
  logic [NODE_W-1:0] lk_node;
  logic lk_used;
  logic lk_hdr_perr;
  logic lk_br_perr;
  logic lk_sync;
  logic [W_W-1:0] lk_weight;
  logic [NRESP-1:0][1:0] lk_kind;
  logic [NRESP-1:0][VAL_W-1:0] lk_value;

  // Max stage registers: each branch's stored child path (0 where none is stored or counted), and
  // whether a branch names the node three above (in prev_sum now), two above (in last_sum now)
  // or just above (in last_sum in the sum stage).
  logic mx_valid;
  logic [NODE_W-1:0] mx_node;
  logic mx_used;
  logic [W_W-1:0] mx_weight;
  logic [NRESP-1:0][SUM_W-1:0] mx_branch;
  logic mx_from_last;
  logic mx_from_prev;
  logic mx_next_from_last;

  // Sum stage registers: the heaviest child path known so far, and whether a child is the node
  // summed in the cycle before (its sum is in last_sum).
  logic sum_valid;
  logic [NODE_W-1:0] sum_node;
  logic sum_used;
  logic [W_W-1:0] sum_weight;
  logic [SUM_W-1:0] sum_max;
  logic sum_from_last;
  logic [SUM_W-1:0] last_sum;

  // The sum of the cycle before and the one before that, and the node last_sum belongs to: the
  // pending store of a path weight.
  logic last_valid;
  logic last_used;
  logic [NODE_W-1:0] last_node;
  logic [SUM_W-1:0] prev_sum;

  // Budget stage: the root's heaviest path is in last_sum.
  logic bud_valid;

  // Per-node results of the running pass; entries of nodes not yet looked up (or summed) are
  // never read, so they need no clearing between passes.
  logic [NODES-1:0] seen_used;
  logic [NODES-1:0][SUM_W-1:0] path_weight;

  // Only the root in the look-up stage ends the fetching: every node is fetched exactly once.
  assign fetch = ((state == S_IDLE) && ctl.start)
      || ((state == S_SCAN) && lk_valid && (lk_node != '0));
  assign fetch_sym = bank.rd_sym;

  // Entry payload is data: it matters only while lk_used, which is reset.
  always_ff @(posedge clk) begin
    if (fetch) begin
      lk_sync   <= bank.rd_sync;
      lk_weight <= bank.rd_weight[fetch_sym];
      lk_kind   <= bank.rd_kind;
      lk_value  <= bank.rd_value;
    end
  end

  // ---------------------------------------------------------------- sum stage
  logic [SUM_W-1:0] node_path_weight;
  logic over_budget;

  // Cannot overflow: every path has at most NODES nodes, and SUM_W covers NODES*(2^W_W-1).
  logic [SUM_W-1:0] heaviest_below;

  assign heaviest_below = (sum_from_last && (last_sum > sum_max)) ? last_sum : sum_max;
  assign node_path_weight = SUM_W'(sum_weight) + heaviest_below;

  // ---------------------------------------------------------------- budget stage
  assign over_budget = last_sum > ctl.budget;

  // ---------------------------------------------------------------- max stage
  logic [SUM_W-1:0] mx_max;

  // The heaviest of the branches and the sums of the nodes two and three above (when a branch
  // names them). Up to four branches, every candidate is compared with every other side by side,
  // one compare deep; with more, a balanced tree of pairwise maxima first reduces the branches to
  // four groups. No registered sum enters a compare chain or a mux ahead of one.
  localparam int GROUPS = (NRESP < 4) ? NRESP : 4;
  localparam int GROUP_SPAN = NRESP / GROUPS;
  localparam int NCAND = GROUPS + 2;

  always_comb begin
    logic [NRESP-1:0][SUM_W-1:0] max_tree;
    logic [NCAND-1:0][SUM_W-1:0] cand;
    logic [NCAND-1:0][NCAND-1:0] over;  // over[a][b]: candidate a is at least candidate b
    logic [NCAND-1:0] wins;

    max_tree = mx_branch;
    for (int span = 1; span < GROUP_SPAN; span = span * 2) begin
      for (int low = 0; low + span < NRESP; low = low + 2 * span) begin
        if (max_tree[low+span] > max_tree[low]) begin
          max_tree[low] = max_tree[low+span];
        end
      end
    end
    for (int group = 0; group < GROUPS; group++) begin
      cand[group] = max_tree[group*GROUP_SPAN];
    end
    cand[GROUPS]   = mx_from_last ? last_sum : '0;
    cand[GROUPS+1] = mx_from_prev ? prev_sum : '0;
    for (int a = 0; a < NCAND; a++) begin
      for (int b = 0; b < NCAND; b++) begin
        over[a][b] = cand[a] >= cand[b];
      end
    end
    // The first candidate that is at least every later one and above every earlier one wins.
    for (int a = 0; a < NCAND; a++) begin
      wins[a] = 1'b1;
      for (int b = 0; b < NCAND; b++) begin
        if (b < a) begin
          wins[a] = wins[a] && !over[b][a];
        end else if (b > a) begin
          wins[a] = wins[a] && over[a][b];
        end
      end
    end
    mx_max = '0;
    for (int a = 0; a < NCAND; a++) begin
      if (wins[a]) begin
        mx_max = cand[a];
      end
    end
  end

  // ---------------------------------------------------------------- look-up stage
  logic [NRESP-1:0][SUM_W-1:0] lk_branch;
  logic lk_in_sum;
  logic lk_in_last;
  logic lk_in_max;
  logic bad_symbol;
  logic bad_child;

  // Per branch: is it a CHILD that breaks the tree rules, and the stored heaviest path below it
  // (0 for LEAF, NONE, branches a sync node does not use, and a child not yet stored, which is
  // flagged instead: in the sum stage now, or in the max stage now).
  always_comb begin
    logic [VAL_W-1:0] child;
    logic branch_checked;
    logic child_ok;
    logic child_in_sum;
    logic child_in_last;
    logic child_in_max;

    bad_child  = 1'b0;
    lk_in_max  = 1'b0;
    lk_in_sum  = 1'b0;
    lk_in_last = 1'b0;
    lk_branch  = '0;
    for (int br = 0; br < NRESP; br++) begin
      child = lk_value[br];
      // A sync node serves every response with branch 0, so only that branch exists.
      branch_checked = (br == 0) || !lk_sync;
      // The full value is compared, so a child index at or above NODES is caught even where the
      // value field is wider than a node index.
      child_ok = (int'(child) > int'(lk_node))
          && (int'(child) < NODES)
          && seen_used[child[NODE_W-1:0]];
      child_in_sum = sum_valid && (int'(child) == int'(sum_node));
      child_in_last = last_valid && (int'(child) == int'(last_node));
      child_in_max = mx_valid && (int'(child) == int'(mx_node));
      if (branch_checked && (lk_kind[br] == KIND_CHILD)) begin
        if (!child_ok) begin
          bad_child = 1'b1;
        end else if (child_in_sum) begin
          lk_in_sum = 1'b1;
        end else if (child_in_last) begin
          lk_in_last = 1'b1;
        end else if (child_in_max) begin
          lk_in_max = 1'b1;
        end else begin
          lk_branch[br] = path_weight[child[NODE_W-1:0]];
        end
      end
    end
  end

  assign bad_symbol = (lk_weight == '0);

  // ---------------------------------------------------------------- pass sequencing
  logic node_fault;
  logic root_missing;
  logic [3:0] fault_reason;
  logic root_summed;
  logic table_fault;

  // Result, held from the end of the pass until the next start.
  logic result_pass;
  logic [3:0] result_reason;
  logic [NODE_W-1:0] result_node;
  logic [SUM_W-1:0] result_weight;

  // A header is checkable from reset, so its parity is checked at every node; the branch slots
  // only at a used node, where WR_NODE wrote all of them (also at a sync node).
  always_comb begin
    table_fault = (state == S_IDLE) && ctl.start && table_perr;
    node_fault = lk_valid && (lk_hdr_perr || (lk_used && (lk_br_perr || bad_symbol || bad_child)));
    root_missing = lk_valid && (lk_node == '0) && !lk_used;
    root_summed = sum_valid && (sum_node == '0);
    // Parity comes first, then a bad symbol before a bad child of the same node, following the
    // order of the checks. The symbol and children are not judged from a faulty entry.
    if (lk_hdr_perr || lk_br_perr) begin
      fault_reason = VF_PARITY;
    end else if (bad_symbol) begin
      fault_reason = VF_BAD_SYMBOL;
    end else begin
      fault_reason = VF_BAD_CHILD;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
      fetch_node <= LAST_NODE;
      lk_valid <= 1'b0;
      lk_node <= LAST_NODE;
      lk_used <= 1'b0;
      lk_hdr_perr <= 1'b0;
      lk_br_perr <= 1'b0;
      check_bank <= BANK_A;
      recheck <= 1'b0;
      mx_valid <= 1'b0;
      mx_node <= LAST_NODE;
      mx_used <= 1'b0;
      sum_valid <= 1'b0;
      sum_node <= LAST_NODE;
      sum_used <= 1'b0;
      bud_valid <= 1'b0;
      last_valid <= 1'b0;
      seen_used <= '0;
      result_pass <= 1'b0;
      result_reason <= VF_NONE;
      result_node <= '0;
      result_weight <= '0;
    end else begin
      if (fetch) begin
        lk_node <= fetch_node;
        lk_used <= bank.rd_used;
        lk_hdr_perr <= hdr_perr;
        lk_br_perr <= |slot_perr;
      end
      // A sum made in the pass is stored in the cycle after its sum stage.
      last_valid <= (state == S_SCAN) && sum_valid;
      case (state)
        S_IDLE: begin
          if (ctl.start) begin
            check_bank <= start_bank;
            recheck <= ctl.start_active;
            result_pass <= 1'b0;
            result_node <= '0;
            result_weight <= '0;
            if (table_fault) begin
              // Node 0 is reported; the pass ends before any node is looked up.
              state <= S_DONE;
              result_reason <= VF_TABLE_PARITY;
            end else begin
              state <= S_SCAN;
              fetch_node <= fetch_node - 1'b1;
              lk_valid <= 1'b1;
              result_reason <= VF_NONE;
            end
          end
        end
        S_SCAN: begin
          // Fetch: the next node down, until the root has been fetched. The address wraps after
          // the root and is not used again before the end of the pass resets it.
          lk_valid <= fetch;
          if (fetch) begin
            fetch_node <= fetch_node - 1'b1;
          end
          // Look-up: record the node and hand it to the sum stage, or end the pass on a fault.
          if (lk_valid) begin
            seen_used[lk_node] <= lk_used;
          end
          mx_valid  <= lk_valid;
          mx_node   <= lk_node;
          mx_used   <= lk_used;
          sum_valid <= mx_valid;
          sum_node  <= mx_node;
          sum_used  <= mx_used;
          // Sum: the root's heaviest path goes on to the budget stage.
          bud_valid <= root_summed;
          if (node_fault) begin
            state <= S_DONE;
            result_reason <= fault_reason;
            result_node <= lk_node;
          end else if (root_missing) begin
            state <= S_DONE;
            result_reason <= VF_NO_ROOT;
          end else if (bud_valid) begin
            // Budget: the last step of a pass without a fault.
            state <= S_DONE;
            result_weight <= last_sum;
            if (over_budget) begin
              result_reason <= VF_OVER_BUDGET;
            end else begin
              result_pass <= 1'b1;
            end
          end
        end
        S_DONE: begin
          state <= S_IDLE;
          fetch_node <= LAST_NODE;
          lk_valid <= 1'b0;
          mx_valid <= 1'b0;
          sum_valid <= 1'b0;
          bud_valid <= 1'b0;
        end
        default: begin
          state <= S_IDLE;
          fetch_node <= LAST_NODE;
          lk_valid <= 1'b0;
          mx_valid <= 1'b0;
          sum_valid <= 1'b0;
          bud_valid <= 1'b0;
        end
      endcase
    end
  end

  // Data registers of the max and sum stages and the stored path weights, written only for used
  // nodes whose checks passed. last_sum and prev_sum are read only through the from-last and
  // from-prev flags, which are set only for a used node, and only in the cycles right after that
  // node's sum.
  always_ff @(posedge clk) begin
    mx_weight <= lk_weight;
    mx_branch <= lk_branch;
    mx_from_last <= lk_in_sum;
    mx_from_prev <= lk_in_last;
    mx_next_from_last <= lk_in_max;
    sum_weight <= mx_weight;
    sum_max <= mx_max;
    sum_from_last <= mx_next_from_last;
    last_sum <= node_path_weight;
    prev_sum <= last_sum;
    last_node <= sum_node;
    last_used <= sum_used;
    if (last_valid && last_used) begin
      path_weight[last_node] <= last_sum;
    end
  end

  // done and set_valid come from the state register, so the report and the validated flag carry
  // the same result at the same edge.
  assign ctl.done = (state == S_DONE);
  assign ctl.pass = result_pass;
  assign ctl.bank = check_bank;
  assign ctl.recheck = recheck;
  assign ctl.reason = result_reason;
  assign ctl.node = result_node;
  assign ctl.weight = result_weight;
  // tree_bank decides what a pass means for the active bank: it can clear that flag, not set it.
  assign bank.set_valid = (state == S_DONE);
  assign bank.set_bank = check_bank;
  assign bank.set_pass = result_pass;

  // ---------------------------------------------------------------- READ service
  // A request in cycle r is answered in cycle r+1 from registers. The payload needs no reset: it
  // is read only with rd_ack.
  logic rd_ack;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ack <= 1'b0;
    end else begin
      rd_ack <= serve_read;
    end
  end

  always_ff @(posedge clk) begin
    if (serve_read) begin
      ctl.rd_used <= bank.rd_used;
      ctl.rd_sync <= bank.rd_sync;
      ctl.rd_node_sym <= bank.rd_sym;
      ctl.rd_hdr_perr <= hdr_perr;
      ctl.rd_kind <= bank.rd_kind[ctl.rd_resp];
      ctl.rd_value <= bank.rd_value[ctl.rd_resp];
      ctl.rd_br_perr <= slot_perr[ctl.rd_resp];
      ctl.rd_weight <= bank.rd_weight[ctl.rd_sym];
      ctl.rd_weight_perr <= weight_perr[ctl.rd_sym];
      ctl.rd_yalpha <= bank.rd_yalpha;
      ctl.rd_yalpha_perr <= yalpha_perr;
    end
  end

  assign ctl.rd_ack = rd_ack;

endmodule

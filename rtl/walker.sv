// walker: runs the experiments of a RUN on the active tree bank, one at a time. It applies each
// node's symbol on x, follows the branch the response on y selects, and ends every experiment
// in exactly one verdict word (doc/spec.rst, "Units", walker; "Timeout"; "Timing").
module walker
  import twig_seq_pkg::*;
#(
    parameter int X_W = 2,
    parameter int Y_W = 2,
    parameter int NODES = 32,
    parameter int W_W = 4,
    parameter int LABEL_W = 5,
    parameter int RUN_W = 8,
    parameter int TIMEOUT_CYC = 256
) (
    input logic clk,
    input logic rst_n,
    output logic x_valid,
    input logic x_ready,
    output logic [X_W-1:0] x_data,
    input logic y_valid,
    output logic y_ready,
    input logic [Y_W-1:0] y_data,
    output logic busy,
    ctl_walk_if.walker ctl,
    walk_bank_if.walker bank,
    word_stream_if.src verdict
);

  localparam int NODE_W = $clog2(NODES);
  localparam int VAL_W = (NODE_W > LABEL_W) ? NODE_W : LABEL_W;
  localparam int NRESP = 2 ** Y_W;
  localparam int SUM_W = $clog2(NODES * (2 ** W_W - 1) + 1);
  localparam int STEP_W = $clog2(NODES + 1);
  localparam int TIMER_W = $clog2(TIMEOUT_CYC + 1);
  localparam logic [TIMER_W-1:0] TIMER_FIRST = TIMER_W'(1);
  localparam logic [TIMER_W-1:0] TIMER_LAST = TIMER_W'(TIMEOUT_CYC);
  // One bit wider than a node value, so that NODES itself is representable for the range check.
  localparam logic [VAL_W:0] NODES_LIMIT = (VAL_W + 1)'(NODES);
  localparam logic [7:0] STRAY_MAX = 8'hFF;

  typedef enum logic [1:0] {
    S_IDLE,
    S_WAIT_X,
    S_WAIT_Y,
    S_VERDICT
  } walk_state_t;

  // ---------------------------------------------------------------- registers
  walk_state_t state;
  walk_state_t state_next;
  logic exp_bank;  // bank latched at experiment start
  logic exp_bank_next;
  // Budget taken at experiment start less the weights applied so far. Keeping the difference
  // rather than the budget leaves only a compare, no adder, in the response-accept cycle.
  logic [SUM_W-1:0] headroom;
  logic [SUM_W-1:0] headroom_next;
  logic [NODE_W-1:0] cur_node;
  logic [NODE_W-1:0] cur_node_next;
  logic [SUM_W-1:0] weight_sum;  // weights of the symbols taken on x
  logic [SUM_W-1:0] weight_sum_next;
  logic [STEP_W-1:0] steps;  // symbols taken on x
  logic [STEP_W-1:0] steps_next;
  logic [TIMER_W-1:0] timer;  // cycle of the current step, 1 in the first cycle x is valid
  logic [TIMER_W-1:0] timer_next;
  // Copy of the current node's branch table: in the cycle a response is accepted the single read
  // port already addresses the child, so the current node's branches must come from flops.
  logic node_sync;
  logic node_sync_next;
  logic [NRESP-1:0][1:0] node_kind;
  logic [NRESP-1:0][1:0] node_kind_next;
  logic [NRESP-1:0][VAL_W-1:0] node_value;
  logic [NRESP-1:0][VAL_W-1:0] node_value_next;
  logic x_valid_q;
  logic x_valid_next;
  logic [X_W-1:0] x_data_q;
  logic [X_W-1:0] x_data_next;
  // Responses are always taken. Reset sets the flop, so y_ready is high from the first cycle
  // out of reset and comes from a register, not from rst_n.
  logic y_ready_q;
  logic [2:0] end_status;  // status of the verdict held
  logic [2:0] end_status_next;
  logic [VAL_W-1:0] end_leaf;  // leaf label (OK) or the node where the experiment ended
  logic [VAL_W-1:0] end_leaf_next;
  logic [RUN_W-1:0] repeats_left;  // experiments of the RUN not yet started
  logic [RUN_W-1:0] repeats_next;
  logic busy_q;
  logic busy_next;
  logic [7:0] stray_count;
  logic [7:0] stray_next;

  // ---------------------------------------------------------------- decode
  logic [RUN_W-1:0] repeats_avail;
  logic start;
  logic x_taken;
  logic resp_accept;
  logic timer_expired;
  logic [Y_W-1:0] branch_sel;
  logic [1:0] sel_kind;
  logic [VAL_W-1:0] sel_value;
  logic [NODE_W-1:0] child_node;
  logic child_ok;
  logic [W_W-1:0] entry_weight;
  logic [W_W-1:0] x_weight;
  logic root_over_budget;
  logic child_over_budget;
  logic enter_node;  // the node the read port addresses becomes the current one

  // A run_start strobe loads the RUN count (its first experiment included); ABORT drops every
  // experiment not yet started, also one that would have started in this very cycle. cmd_rx
  // issues one command per cycle, so the two strobes never coincide; run_start is given priority.
  always_comb begin
    repeats_avail = repeats_left;
    if (ctl.run_abort) begin
      repeats_avail = '0;
    end
    if (ctl.run_start) begin
      repeats_avail = ctl.run_count;
    end
  end

  // A pending swap is taken before the next experiment: never start while it waits, so the
  // pointer flip and the latch of the pointer cannot fall in the same cycle.
  assign start = (state == S_IDLE) && (repeats_avail != '0) && !bank.swap_pending;
  assign x_taken = x_valid_q && x_ready;
  // Entering S_WAIT_Y only after x was taken makes the earliest response the next cycle's.
  assign resp_accept = (state == S_WAIT_Y) && y_valid && y_ready_q;
  assign timer_expired = (timer == TIMER_LAST);

  // Branch selection from the flopped branch table; a sync node uses branch 0 for every response.
  assign branch_sel = node_sync ? '0 : y_data;
  assign sel_kind = node_kind[branch_sel];
  assign sel_value = node_value[branch_sel];
  assign child_node = sel_value[NODE_W-1:0];

  // The read port serves the root in IDLE (on the active pointer, as the experiment latches it in
  // that cycle), the child the response selects while waiting for it, the current node otherwise.
  always_comb begin
    bank.rd_bank = exp_bank;
    bank.rd_node = cur_node;
    unique case (state)
      S_IDLE: begin
        bank.rd_bank = bank.active_bank;
        bank.rd_node = '0;
      end
      S_WAIT_Y: begin
        bank.rd_node = child_node;
      end
      default: begin
      end
    endcase
  end

  // The walker does not rely on VALIDATE for its own safety. A CHILD that names a node out of
  // range, an unused node, or a node not above the current one (a back arc) is treated as a NONE
  // branch: NO_MATCH at the current node. Indices therefore strictly increase along every path,
  // so an experiment ends within NODES steps and the step count cannot overflow.
  assign child_ok = ({1'b0, sel_value} < NODES_LIMIT) && (child_node > cur_node) && bank.rd_used;

  // entry_weight: the symbol of the node being read (root or child), for the budget check
  // before its x is presented. x_weight: the symbol on x, added when the target takes it.
  assign entry_weight = bank.rd_weight[bank.rd_sym];
  assign x_weight = bank.rd_weight[x_data_q];
  // sum + w > budget, written as w > budget - sum; a weight always fits in SUM_W bits.
  assign root_over_budget = SUM_W'(entry_weight) > ctl.budget;
  assign child_over_budget = SUM_W'(entry_weight) > headroom;

  // ---------------------------------------------------------------- experiment FSM
  always_comb begin
    state_next = state;
    exp_bank_next = exp_bank;
    headroom_next = headroom;
    cur_node_next = cur_node;
    weight_sum_next = weight_sum;
    steps_next = steps;
    timer_next = timer;
    node_sync_next = node_sync;
    node_kind_next = node_kind;
    node_value_next = node_value;
    x_valid_next = x_valid_q;
    x_data_next = x_data_q;
    end_status_next = end_status;
    end_leaf_next = end_leaf;
    enter_node = 1'b0;

    unique case (state)
      S_IDLE: begin
        if (start) begin
          exp_bank_next = bank.active_bank;
          headroom_next = ctl.budget;
          cur_node_next = '0;
          weight_sum_next = '0;
          steps_next = '0;
          end_leaf_next = '0;
          // A validated bank always has its root; an unused one is handled as a bad child.
          if (!bank.rd_used) begin
            end_status_next = ST_NO_MATCH;
            state_next = S_VERDICT;
          end else if (root_over_budget) begin
            end_status_next = ST_BUDGET;
            state_next = S_VERDICT;
          end else begin
            enter_node = 1'b1;
          end
        end
      end

      S_WAIT_X: begin
        if (x_taken) begin
          weight_sum_next = weight_sum + SUM_W'(x_weight);
          headroom_next = headroom - SUM_W'(x_weight);
          steps_next = steps + STEP_W'(1);
        end
        // A symbol taken in the last cycle still counts, but its response could only come
        // after the limit. Withdrawing an untaken x is the one drop the x stream allows.
        if (timer_expired) begin
          x_valid_next = 1'b0;
          end_status_next = ST_TIMEOUT;
          end_leaf_next = VAL_W'(cur_node);
          state_next = S_VERDICT;
        end else begin
          timer_next = timer + TIMER_FIRST;
          if (x_taken) begin
            x_valid_next = 1'b0;
            state_next   = S_WAIT_Y;
          end
        end
      end

      S_WAIT_Y: begin
        if (resp_accept) begin
          // Every outcome but a CHILD within budget ends here; set the common case first.
          state_next = S_VERDICT;
          end_leaf_next = VAL_W'(cur_node);
          end_status_next = ST_NO_MATCH;
          if (!bank.rd_yalpha[y_data]) begin
            end_status_next = ST_ILLEGAL_Y;
          end else begin
            unique case (sel_kind)
              KIND_LEAF: begin
                end_status_next = ST_OK;
                end_leaf_next   = VAL_W'(sel_value[LABEL_W-1:0]);
              end
              KIND_CHILD: begin
                if (!child_ok) begin
                  end_status_next = ST_NO_MATCH;
                end else if (child_over_budget) begin
                  cur_node_next   = child_node;
                  end_status_next = ST_BUDGET;
                  end_leaf_next   = VAL_W'(child_node);
                end else begin
                  cur_node_next = child_node;
                  enter_node = 1'b1;
                end
              end
              // NONE, and the unused kind code, end the walk without a match.
              default: begin
                end_status_next = ST_NO_MATCH;
              end
            endcase
          end
        end else if (timer_expired) begin
          end_status_next = ST_TIMEOUT;
          end_leaf_next = VAL_W'(cur_node);
          state_next = S_VERDICT;
        end else begin
          timer_next = timer + TIMER_FIRST;
        end
      end

      S_VERDICT: begin
        if (verdict.ready) begin
          state_next = S_IDLE;
        end
      end
    endcase

    // Entering a node (the root from IDLE, a child on its response): the read port addresses
    // that node in this cycle, so its branch table is copied and its x is valid next cycle.
    if (enter_node) begin
      node_sync_next = bank.rd_sync;
      node_kind_next = bank.rd_kind;
      node_value_next = bank.rd_value;
      x_data_next = bank.rd_sym;
      x_valid_next = 1'b1;
      timer_next = TIMER_FIRST;
      state_next = S_WAIT_X;
    end
  end

  // ---------------------------------------------------------------- RUN bookkeeping
  always_comb begin
    repeats_next = repeats_avail;
    if (start) begin
      repeats_next = repeats_avail - RUN_W'(1);
    end
  end

  // busy covers the whole RUN, including the IDLE cycles between its experiments.
  assign busy_next = (state_next != S_IDLE) || (repeats_next != '0);

  // A response that no experiment waits for (idle, verdict held, x not yet taken, the cycle x
  // is taken, or after a TIMEOUT) is dropped, so it is never taken for a later response.
  always_comb begin
    stray_next = stray_count;
    if (y_valid && y_ready_q && !resp_accept && (stray_count != STRAY_MAX)) begin
      stray_next = stray_count + 8'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
      exp_bank <= BANK_A;
      headroom <= '0;
      cur_node <= '0;
      weight_sum <= '0;
      steps <= '0;
      timer <= '0;
      node_sync <= 1'b0;
      node_kind <= '0;
      node_value <= '0;
      x_valid_q <= 1'b0;
      x_data_q <= '0;
      y_ready_q <= 1'b1;
      end_status <= ST_OK;
      end_leaf <= '0;
      repeats_left <= '0;
      busy_q <= 1'b0;
      stray_count <= '0;
    end else begin
      state <= state_next;
      exp_bank <= exp_bank_next;
      headroom <= headroom_next;
      cur_node <= cur_node_next;
      weight_sum <= weight_sum_next;
      steps <= steps_next;
      timer <= timer_next;
      node_sync <= node_sync_next;
      node_kind <= node_kind_next;
      node_value <= node_value_next;
      x_valid_q <= x_valid_next;
      x_data_q <= x_data_next;
      y_ready_q <= 1'b1;
      end_status <= end_status_next;
      end_leaf <= end_leaf_next;
      repeats_left <= repeats_next;
      busy_q <= busy_next;
      stray_count <= stray_next;
    end
  end

  // ---------------------------------------------------------------- outputs
  assign x_valid = x_valid_q;
  assign x_data = x_data_q;
  assign y_ready = y_ready_q;
  assign busy = busy_q;

  assign verdict.valid = (state == S_VERDICT);
  assign verdict.data = make_verdict(
      end_status, R_LEAF_W'(end_leaf), R_SUM_W'(weight_sum), R_STEPS_W'(steps)
  );

  // Low in the cycle an experiment starts, so a swap can only be taken with no start under way.
  assign bank.walker_idle = (state == S_IDLE) && !start;

  assign ctl.busy = busy_q;
  assign ctl.repeats_left = repeats_left;
  assign ctl.stray_count = stray_count;
  always_comb begin
    unique case (state)
      S_IDLE: ctl.state = WS_IDLE;
      S_VERDICT: ctl.state = WS_VERDICT;
      default: ctl.state = WS_RUNNING;
    endcase
  end

endmodule

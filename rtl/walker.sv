// walker: runs the experiments of a RUN on the active tree bank, one at a time. It applies each
// node's symbol on x, follows the branch the response on y selects, checks the parity of every
// stored bit it uses, and ends every experiment in exactly one verdict word, or for a quiet RUN
// sends only the non-OK verdicts and a SUMMARY (doc/spec.rst, "walker", "Timeout", "Timing").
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
    output logic fail,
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
  localparam int STRAY_W = R_STRAY_W;
  localparam logic [TIMER_W-1:0] TIMER_FIRST = TIMER_W'(1);
  localparam logic [TIMER_W-1:0] TIMER_LAST = TIMER_W'(TIMEOUT_CYC);
  // One bit wider than a node value, so that NODES itself is representable for the range check.
  localparam logic [VAL_W:0] NODES_LIMIT = (VAL_W + 1)'(NODES);
  localparam logic [STRAY_W-1:0] STRAY_MAX = '1;

  typedef enum logic [2:0] {
    S_IDLE,     // between experiments, at the root
    S_WAIT_X,   // x presented; the first cycle at a node also checks its parity
    S_WAIT_Y,   // x taken, waiting for the response
    S_CHECK,    // parity check of a node decided on but not entered
    S_VERDICT,  // verdict offered to res_tx
    S_SKIP,     // OK verdict of a quiet RUN: the cycle it would have been offered in
    S_SUMMARY   // SUMMARY of a quiet RUN offered to res_tx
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
  // The node entered, or in CHECK the node decided on (whose header is under check).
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
  logic [NRESP-1:0] node_br_par;
  logic [NRESP-1:0] node_br_par_next;
  // Header and symbol weight the read port returned in the previous cycle: the node just entered
  // or decided on. Loaded every cycle without an enable, so the parity checks add no logic to the
  // response-accept path; they are checked one cycle later, from these flops.
  logic hdr_used;
  logic hdr_sync;
  logic [X_W-1:0] hdr_sym;
  logic hdr_par;
  logic [W_W-1:0] hdr_weight;
  logic hdr_weight_par;
  logic x_valid_q;
  logic x_valid_next;
  logic [X_W-1:0] x_data_q;
  logic [X_W-1:0] x_data_next;
  // Responses are always taken. Reset sets the flop, so y_ready is high from the first cycle
  // out of reset and comes from a register, not from rst_n.
  logic y_ready_q;
  logic [2:0] end_status;  // status of the verdict held, or decided on in CHECK
  logic [2:0] end_status_next;
  logic [VAL_W-1:0] end_leaf;  // leaf label (OK) or the node where the experiment ended
  logic [VAL_W-1:0] end_leaf_next;
  logic [RUN_W-1:0] repeats_left;  // experiments of the RUN not yet started
  logic [RUN_W-1:0] repeats_next;
  logic run_quiet;  // the RUN in progress is quiet
  logic run_quiet_next;
  // Quiet-RUN summary: experiments that ended in a verdict, the non-OK ones, and the first
  // non-OK verdict's status and leaf. A RUN has at most 2^RUN_W-1 experiments.
  logic [RUN_W-1:0] sum_completed;
  logic [RUN_W-1:0] sum_completed_next;
  logic [RUN_W-1:0] sum_non_ok;
  logic [RUN_W-1:0] sum_non_ok_next;
  logic [2:0] sum_first_status;
  logic [2:0] sum_first_status_next;
  logic [VAL_W-1:0] sum_first_leaf;
  logic [VAL_W-1:0] sum_first_leaf_next;
  logic busy_q;
  logic busy_next;
  logic fail_q;
  logic fail_next;
  logic [STRAY_W-1:0] stray_count;
  logic [STRAY_W-1:0] stray_next;

  // ---------------------------------------------------------------- decode
  logic [RUN_W-1:0] repeats_avail;
  logic run_over;
  logic start;
  logic x_taken;
  logic resp_accept;
  logic timer_expired;
  logic [Y_W-1:0] branch_sel;
  logic [1:0] sel_kind;
  logic [VAL_W-1:0] sel_value;
  logic [NODE_W-1:0] child_node;
  logic child_valid;
  logic [W_W-1:0] entry_weight;
  logic [W_W-1:0] x_weight;
  logic root_over_budget;
  logic child_over_budget;
  logic entry_check;
  logic hdr_fault;
  logic weight_fault;
  logic entry_fault;
  logic check_fault;
  logic parity_error;  // BANK_ERROR is decided in this cycle
  logic enter_node;  // the node the read port addresses becomes the current one
  logic verdict_made;  // an experiment ends in a verdict at this edge
  logic [2:0] verdict_status;
  logic [VAL_W-1:0] verdict_leaf;
  logic at_boundary;  // no experiment is in progress and no word is held after this edge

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

  // At an experiment boundary the RUN ends when nothing is left to start or when the active bank
  // is no longer validated (a parity error, or a failed re-check): its repeats are cancelled.
  assign run_over = (repeats_avail == '0) || !bank.active_validated;

  // A pending swap is taken before the next experiment: never start while it waits, so the
  // pointer flip and the latch of the pointer cannot fall in the same cycle.
  assign start = (state == S_IDLE) && (repeats_avail != '0) && bank.active_validated &&
      !bank.swap_pending;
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
  // range or not above the current one (a back arc) is treated as a NONE branch, and so is an
  // unused child (after its check): NO_MATCH at the current node. Indices therefore strictly
  // increase along every path, so an experiment ends within NODES steps and the step count
  // cannot overflow.
  assign child_valid = ({1'b0, sel_value} < NODES_LIMIT) && (child_node > cur_node);

  // entry_weight: the symbol of the node being read (root or child), for the budget check
  // before its x is presented. x_weight: the symbol on x, added when the target takes it.
  assign entry_weight = bank.rd_weight[bank.rd_sym];
  assign x_weight = bank.rd_weight[x_data_q];
  // sum + w > budget, written as w > budget - sum; a weight always fits in SUM_W bits.
  assign root_over_budget = SUM_W'(entry_weight) > ctl.budget;
  assign child_over_budget = SUM_W'(entry_weight) > headroom;

  // ---------------------------------------------------------------- parity checks
  // The first cycle at an entered node is the only one with timer = 1 in S_WAIT_X. Its header
  // (as read at entry), every slot of the flopped branch table, the weight of the symbol on x
  // and the output alphabet are checked there, all from registers, never in the cycle a
  // response is accepted. A node decided on but not entered gets its header, and for BUDGET the
  // weight compared, checked in S_CHECK from the same header flops.
  assign entry_check = (state == S_WAIT_X) && (timer == TIMER_FIRST);
  assign hdr_fault = ^{hdr_used, hdr_sync, hdr_sym, hdr_par};
  assign weight_fault = ^{hdr_weight, hdr_weight_par};

  always_comb begin
    entry_fault = hdr_fault;
    for (int resp = 0; resp < NRESP; resp++) begin
      entry_fault = entry_fault || ^{node_kind[resp], node_value[resp], node_br_par[resp]};
    end
    entry_fault = entry_fault || ^{x_weight, bank.rd_weight_par[x_data_q]};
    entry_fault = entry_fault || ^{bank.rd_yalpha, bank.rd_yalpha_par};
  end

  assign check_fault  = hdr_fault || ((end_status == ST_BUDGET) && weight_fault);
  assign parity_error = (entry_check && entry_fault) || ((state == S_CHECK) && check_fault);

  // ---------------------------------------------------------------- verdict decode
  // Which verdict, if any, is made at this edge. It never depends on the child's bank read (a
  // child decided on but not entered goes to S_CHECK first), so fail and the summary counts it
  // feeds stay off the response-accept path.
  always_comb begin
    verdict_made   = 1'b0;
    verdict_status = end_status;
    verdict_leaf   = end_leaf;
    unique case (state)
      S_WAIT_X: begin
        if (parity_error) begin
          verdict_made   = 1'b1;
          verdict_status = ST_BANK_ERROR;
          verdict_leaf   = VAL_W'(cur_node);
        end else if (timer_expired) begin
          verdict_made   = 1'b1;
          verdict_status = ST_TIMEOUT;
          verdict_leaf   = VAL_W'(cur_node);
        end
      end
      S_WAIT_Y: begin
        verdict_leaf = VAL_W'(cur_node);
        if (resp_accept) begin
          // The alphabet first (also at a sync node), then the branch. A CHILD out of range or
          // not above the current node is a NONE branch.
          if (!bank.rd_yalpha[y_data]) begin
            verdict_made   = 1'b1;
            verdict_status = ST_ILLEGAL_Y;
          end else if (sel_kind == KIND_LEAF) begin
            verdict_made   = 1'b1;
            verdict_status = ST_OK;
            verdict_leaf   = VAL_W'(sel_value[LABEL_W-1:0]);
          end else if ((sel_kind != KIND_CHILD) || !child_valid) begin
            verdict_made   = 1'b1;
            verdict_status = ST_NO_MATCH;
          end
        end else if (timer_expired) begin
          verdict_made   = 1'b1;
          verdict_status = ST_TIMEOUT;
        end
      end
      S_CHECK: begin
        // The decided verdict (NO_MATCH or BUDGET) stands unless the node fails its check.
        verdict_made = 1'b1;
        if (parity_error) begin
          verdict_status = ST_BANK_ERROR;
          verdict_leaf   = VAL_W'(cur_node);
        end
      end
      default: begin
      end
    endcase
  end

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
    node_br_par_next = node_br_par;
    x_valid_next = x_valid_q;
    x_data_next = x_data_q;
    end_status_next = end_status;
    end_leaf_next = end_leaf;
    run_quiet_next = run_quiet;
    enter_node = 1'b0;
    at_boundary = 1'b0;

    unique case (state)
      S_IDLE: begin
        if (ctl.run_start) begin
          run_quiet_next = ctl.run_quiet;
        end
        if (start) begin
          exp_bank_next = bank.active_bank;
          headroom_next = ctl.budget;
          cur_node_next = '0;
          weight_sum_next = '0;
          steps_next = '0;
          end_leaf_next = '0;
          // A validated bank always has its root; an unused one ends in NO_MATCH after its check.
          if (!bank.rd_used) begin
            end_status_next = ST_NO_MATCH;
            state_next = S_CHECK;
          end else if (root_over_budget) begin
            end_status_next = ST_BUDGET;
            state_next = S_CHECK;
          end else begin
            enter_node = 1'b1;
          end
        end else begin
          // ABORT or a lost validation at the boundary ends the RUN; a quiet one sends its
          // SUMMARY. busy tells whether a RUN is in progress (it rises after run_start).
          at_boundary = 1'b1;
          if ((busy_q || ctl.run_start) && run_over && run_quiet_next) begin
            state_next = S_SUMMARY;
          end
        end
      end

      S_WAIT_X: begin
        // A symbol taken in the last cycle, or in the cycle its node fails the parity check,
        // still counts, but its response is stray. Withdrawing an untaken x is the one drop the
        // x stream allows.
        if (x_taken) begin
          weight_sum_next = weight_sum + SUM_W'(x_weight);
          headroom_next = headroom - SUM_W'(x_weight);
          steps_next = steps + STEP_W'(1);
        end
        if (verdict_made) begin
          x_valid_next = 1'b0;
        end else begin
          timer_next = timer + TIMER_FIRST;
          if (x_taken) begin
            x_valid_next = 1'b0;
            state_next   = S_WAIT_Y;
          end
        end
      end

      S_WAIT_Y: begin
        if (!verdict_made) begin
          if (resp_accept) begin
            // A CHILD in range and above the current node. An unused child or one over budget
            // ends the walk there, after S_CHECK has checked its header (and the weight
            // compared); cur_node names the child then.
            cur_node_next = child_node;
            if (!bank.rd_used) begin
              end_status_next = ST_NO_MATCH;
              end_leaf_next = VAL_W'(cur_node);
              state_next = S_CHECK;
            end else if (child_over_budget) begin
              end_status_next = ST_BUDGET;
              end_leaf_next = VAL_W'(child_node);
              state_next = S_CHECK;
            end else begin
              enter_node = 1'b1;
            end
          end else begin
            timer_next = timer + TIMER_FIRST;
          end
        end
      end

      S_VERDICT: begin
        if (verdict.ready) begin
          at_boundary = 1'b1;
          state_next  = (run_quiet && run_over) ? S_SUMMARY : S_IDLE;
        end
      end

      S_SKIP: begin
        at_boundary = 1'b1;
        state_next  = (run_quiet && run_over) ? S_SUMMARY : S_IDLE;
      end

      S_SUMMARY: begin
        if (verdict.ready) begin
          state_next = S_IDLE;
        end
      end

      S_CHECK: begin
        // Always ends in its verdict, set below.
      end

      default: begin
        state_next = S_IDLE;
      end
    endcase

    // A quiet RUN does not offer an OK verdict: the cycle it would take is skipped, or after
    // the last experiment holds the SUMMARY instead.
    if (verdict_made) begin
      end_status_next = verdict_status;
      end_leaf_next   = verdict_leaf;
      if (run_quiet && (verdict_status == ST_OK)) begin
        state_next = (repeats_avail == '0) ? S_SUMMARY : S_SKIP;
      end else begin
        state_next = S_VERDICT;
      end
    end

    // Entering a node (the root from IDLE, a child on its response): the read port addresses
    // that node in this cycle, so its branch table is copied and its x is valid next cycle.
    if (enter_node) begin
      node_sync_next = bank.rd_sync;
      node_kind_next = bank.rd_kind;
      node_value_next = bank.rd_value;
      node_br_par_next = bank.rd_br_par;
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
    end else if (at_boundary && run_over) begin
      repeats_next = '0;
    end
  end

  // busy covers the whole RUN, including the IDLE cycles between its experiments, up to the
  // RUN's last word taken.
  assign busy_next = (state_next != S_IDLE) || (repeats_next != '0);

  // Set at the edge a non-OK verdict is made, shown or not; a clear at the same edge loses.
  assign fail_next = (fail_q && !ctl.fail_clr) || (verdict_made && (verdict_status != ST_OK));

  always_comb begin
    sum_completed_next = sum_completed;
    sum_non_ok_next = sum_non_ok;
    sum_first_status_next = sum_first_status;
    sum_first_leaf_next = sum_first_leaf;
    if (ctl.run_start) begin
      sum_completed_next = '0;
      sum_non_ok_next = '0;
      sum_first_status_next = ST_OK;
      sum_first_leaf_next = '0;
    end
    if (verdict_made) begin
      sum_completed_next = sum_completed + RUN_W'(1);
      if (verdict_status != ST_OK) begin
        sum_non_ok_next = sum_non_ok + RUN_W'(1);
        if (sum_non_ok == '0) begin
          sum_first_status_next = verdict_status;
          sum_first_leaf_next   = verdict_leaf;
        end
      end
    end
  end

  // A response that no experiment waits for (idle, verdict held, in CHECK, x not yet taken, the
  // cycle x is taken, or after a TIMEOUT) is dropped, so it is never taken for a later response.
  always_comb begin
    stray_next = stray_count;
    if (y_valid && y_ready_q && !resp_accept && (stray_count != STRAY_MAX)) begin
      stray_next = stray_count + STRAY_W'(1);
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
      node_br_par <= '0;
      hdr_used <= 1'b0;
      hdr_sync <= 1'b0;
      hdr_sym <= '0;
      hdr_par <= 1'b0;
      hdr_weight <= '0;
      hdr_weight_par <= 1'b0;
      x_valid_q <= 1'b0;
      x_data_q <= '0;
      y_ready_q <= 1'b1;
      end_status <= ST_OK;
      end_leaf <= '0;
      repeats_left <= '0;
      run_quiet <= 1'b0;
      sum_completed <= '0;
      sum_non_ok <= '0;
      sum_first_status <= ST_OK;
      sum_first_leaf <= '0;
      busy_q <= 1'b0;
      fail_q <= 1'b0;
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
      node_br_par <= node_br_par_next;
      hdr_used <= bank.rd_used;
      hdr_sync <= bank.rd_sync;
      hdr_sym <= bank.rd_sym;
      hdr_par <= bank.rd_hdr_par;
      hdr_weight <= entry_weight;
      hdr_weight_par <= bank.rd_weight_par[bank.rd_sym];
      x_valid_q <= x_valid_next;
      x_data_q <= x_data_next;
      y_ready_q <= 1'b1;
      end_status <= end_status_next;
      end_leaf <= end_leaf_next;
      repeats_left <= repeats_next;
      run_quiet <= run_quiet_next;
      sum_completed <= sum_completed_next;
      sum_non_ok <= sum_non_ok_next;
      sum_first_status <= sum_first_status_next;
      sum_first_leaf <= sum_first_leaf_next;
      busy_q <= busy_next;
      fail_q <= fail_next;
      stray_count <= stray_next;
    end
  end

  // ---------------------------------------------------------------- outputs
  assign x_valid = x_valid_q;
  assign x_data = x_data_q;
  assign y_ready = y_ready_q;
  assign busy = busy_q;
  assign fail = fail_q;

  assign verdict.valid = (state == S_VERDICT) || (state == S_SUMMARY);
  always_comb begin
    if (state == S_SUMMARY) begin
      verdict.data = make_summary(
        R_COUNT_W'(sum_completed),
        R_COUNT_W'(sum_non_ok),
        sum_first_status,
        R_LEAF_W'(sum_first_leaf)
      );
    end else begin
      verdict.data =
          make_verdict(end_status, R_LEAF_W'(end_leaf), R_SUM_W'(weight_sum), R_STEPS_W'(steps));
    end
  end

  // Low in the cycle an experiment starts, so a swap can only be taken with no start under way.
  assign bank.walker_idle = (state == S_IDLE) && !start;
  // The bank's flag is cleared at the edge the BANK_ERROR verdict is registered.
  assign bank.bank_err = parity_error;

  assign ctl.busy = busy_q;
  assign ctl.repeats_left = repeats_left;
  assign ctl.stray_count = stray_count;
  assign ctl.fail = fail_q;
  assign ctl.bank_err_evt = parity_error;
  always_comb begin
    unique case (state)
      S_VERDICT: ctl.state = WS_VERDICT;
      S_SUMMARY: ctl.state = WS_SUMMARY;
      S_WAIT_X, S_WAIT_Y, S_CHECK: ctl.state = WS_RUNNING;
      default: ctl.state = WS_IDLE;
    endcase
  end

endmodule

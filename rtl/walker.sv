// walker: runs the experiments of a RUN on the active tree bank, one at a time. In a node's first
// cycle it prefetches the node's successors into candidate registers, so the response only selects
// one; it checks the parity of every stored bit it uses, ends every experiment in one verdict, and
// for quiet and periodic RUNs sends only non-OK verdicts and a SUMMARY (doc/spec.rst, "walker").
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
    word_stream_if.src verdict,
    walk_per_if.walker per,
    walk_trace_if.walker trace,
    irq_evt_if.walker evt
);

  localparam int NODE_W = $clog2(NODES);
  localparam int VAL_W = (NODE_W > LABEL_W) ? NODE_W : LABEL_W;
  localparam int NRESP = 2 ** Y_W;
  localparam int NSYM = 2 ** X_W;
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
    S_WAIT_X,   // x presented; the first cycle at a node (t = 1) is its entry cycle
    S_WAIT_Y,   // x taken, waiting for the response
    S_CHECK,    // parity check of a node decided on but not entered
    S_VERDICT,  // verdict offered to res_tx
    S_SKIP,     // OK verdict of a quiet RUN: the cycle it would have been offered in
    S_SUMMARY   // SUMMARY of a quiet RUN offered to res_tx
  } walk_state_t;

  // ---------------------------------------------------------------- experiment registers
  walk_state_t state;
  walk_state_t state_next;
  logic exp_bank;  // bank latched at experiment start
  logic exp_bank_next;
  // Budget taken at experiment start less the weights applied so far. Keeping the difference
  // rather than the budget leaves only compares against registers in the entry cycle.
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
  // Header of the current node (or in CHECK of the node decided on), from the start read for the
  // root and from the selected candidate for a child; checked from here, never re-read.
  logic hdr_used;
  logic hdr_used_next;
  logic hdr_sync;
  logic hdr_sync_next;
  logic [X_W-1:0] hdr_sym;
  logic [X_W-1:0] hdr_sym_next;
  logic hdr_par;
  logic hdr_par_next;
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

  // ---------------------------------------------------------------- candidates and copies
  // Payload registers without reset. A candidate is read only in the response-accept cycle of the
  // node whose entry cycle loaded it (S_WAIT_Y always follows that entry cycle); the copies are
  // read only in S_WAIT_X, S_WAIT_Y and S_CHECK, which every experiment reaches only through the
  // start that loads them. Nothing reads them before they are loaded.
  // Candidate y: branch slot y of the current node (slot 0 at a sync node), its range decision,
  // the header of the node it names, and that node's budget decision.
  logic [NRESP-1:0][1:0] cand_kind;
  logic [NRESP-1:0][VAL_W-1:0] cand_value;
  logic [NRESP-1:0] cand_br_par;
  logic [NRESP-1:0] cand_in_range;
  logic [NRESP-1:0] cand_used;
  logic [NRESP-1:0] cand_sync;
  logic [NRESP-1:0][X_W-1:0] cand_sym;
  logic [NRESP-1:0] cand_hdr_par;
  logic [NRESP-1:0] cand_over;
  // Checked copies of the bank's symbol weights and output alphabet, latched at experiment start.
  logic [NSYM-1:0][W_W-1:0] wcopy;
  logic [NSYM-1:0] wcopy_par;
  logic [NRESP-1:0] ycopy;
  logic ycopy_par;

  // ---------------------------------------------------------------- RUN registers
  logic run_active;  // a RUN is in progress (also the all-zero SUMMARY of an ABORTed check)
  logic run_active_next;
  logic run_quiet;  // the RUN in progress is quiet (a periodic RUN always is)
  logic run_quiet_next;
  logic run_periodic;  // the RUN in progress belongs to a periodic check
  logic run_periodic_next;
  logic run_cut_q;  // the RUN lost experiments it had not started (ABORT or cancellation)
  logic run_cut_next;
  logic [RUN_W-1:0] repeats_left;  // experiments of the RUN not yet started
  logic [RUN_W-1:0] repeats_next;
  logic [RUN_W-1:0] exp_index;  // index in its RUN of the experiment in progress, 1 for the first
  logic [RUN_W-1:0] exp_index_next;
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

  // ---------------------------------------------------------------- trace registers
  logic exp_start_q;
  logic exp_end_q;
  logic step_valid_q;
  logic [NODE_W-1:0] step_node_q;
  logic [X_W-1:0] step_x_q;
  logic [Y_W-1:0] step_y_q;
  logic step_has_y_q;

  // ---------------------------------------------------------------- RUN decode
  logic run_begin;  // a RUN word or a period's start begins a RUN in this cycle
  logic [RUN_W-1:0] begin_count;
  logic begin_quiet;
  logic begin_periodic;
  logic [RUN_W-1:0] repeats_avail;
  logic [RUN_W-1:0] repeats_cont;
  logic run_over;
  logic cancel_now;
  logic failed_now;
  logic last_now;
  logic want_summary;
  logic start;
  logic start_cont;
  logic boundary;  // an experiment boundary: the next experiment could start, or the RUN end
  logic run_stops;  // the RUN has nothing more to start: it ends now or sends its SUMMARY next
  logic zero_summary;  // ABORT of a periodic check between its RUNs
  logic summary_taken;
  logic run_end;
  logic abort_cut;

  // A RUN begins on a RUN word (run_start) or on a period's start; cmd_rx sends run_start only
  // while busy is low and period_tmr sends start only while run_idle is high, so both find the
  // walker idle with no RUN in progress, and they never coincide with each other or with ABORT.
  assign run_begin = ctl.run_start || per.start;
  assign begin_count = per.start ? per.count : ctl.run_count;
  assign begin_quiet = per.start || ctl.run_periodic || ctl.run_quiet;
  assign begin_periodic = per.start || ctl.run_periodic;

  // ABORT drops every experiment not yet started, also one that would have started in this
  // very cycle. repeats_cont is the count of a RUN already in progress; everything that decides
  // a RUN's end uses it, so run_end never depends on period_tmr's start (which depends on
  // run_idle and run_end): a RUN that begins is judged at the boundaries that follow.
  assign repeats_cont = ctl.run_abort ? '0 : repeats_left;
  assign repeats_avail = run_begin ? begin_count : repeats_cont;

  // At a boundary the RUN ends when nothing is left to start or when the active bank is no
  // longer validated (a parity error, or a failed re-check): its repeats are cancelled.
  assign run_over = (repeats_cont == '0) || !bank.active_validated;
  assign cancel_now = (repeats_cont != '0) && !bank.active_validated;
  assign failed_now = (sum_non_ok != '0);
  // The last RUN of a periodic check: the check is no longer active, ABORT comes as it ends, or
  // the bank lost its validation. A periodic RUN sends its SUMMARY only if it failed or is the
  // last; any other quiet RUN always does.
  assign last_now = !per.active || ctl.run_abort || cancel_now;
  assign want_summary = run_quiet && (!run_periodic || failed_now || last_now);

  // A pending swap is taken before the next experiment: never start while it waits, so the
  // pointer flip and the latch of the pointer cannot fall in the same cycle.
  assign start = (state == S_IDLE) && (repeats_avail != '0) && bank.active_validated &&
      !bank.swap_pending;

  // In IDLE a boundary is a cycle of a RUN in progress that starts no experiment. A RUN begins
  // only while none is in progress, so for a RUN in progress start equals start_cont.
  assign start_cont = (state == S_IDLE) && (repeats_cont != '0) && bank.active_validated &&
      !bank.swap_pending;

  always_comb begin
    unique case (state)
      S_IDLE: boundary = run_active && !start_cont;
      S_VERDICT: boundary = verdict.ready;
      S_SKIP: boundary = 1'b1;
      default: boundary = 1'b0;
    endcase
  end

  assign run_stops = boundary && run_over;
  assign zero_summary = (state == S_IDLE) && !run_active && ctl.run_abort && per.active;
  assign summary_taken = (state == S_SUMMARY) && verdict.ready;
  assign run_end = (run_stops && !want_summary) || summary_taken;
  assign abort_cut = ctl.run_abort && run_active && (repeats_left != '0);

  // ---------------------------------------------------------------- step decode
  logic x_taken;
  logic resp_accept;
  logic timer_expired;
  logic entry_cycle;
  logic [W_W-1:0] x_weight;
  logic [SUM_W-1:0] headroom_after_x;
  logic [NSYM-1:0] sym_over;
  logic [NSYM-1:0] root_sym_over;
  logic root_over_budget;

  assign x_taken = x_valid_q && x_ready;
  // Entering S_WAIT_Y only after x was taken makes the earliest response the next cycle's.
  assign resp_accept = (state == S_WAIT_Y) && y_valid && y_ready_q;
  assign timer_expired = (timer == TIMER_LAST);
  assign entry_cycle = (state == S_WAIT_X) && (timer == TIMER_FIRST);

  // Weight of the symbol on x, from the copy: added to the sum when the target takes it.
  assign x_weight = wcopy[x_data_q];
  // A node is entered only within budget, so this cannot wrap unless a copy was upset, which
  // the copy check turns into BANK_ERROR in the same cycle.
  assign headroom_after_x = headroom - SUM_W'(x_weight);

  // Budget decision of every symbol as a child's, from registers only and in parallel with the
  // entry cycle's bank reads: sum + w(x) + w(s) > budget, written as w(s) > headroom - w(x). The
  // candidate ports then only select one bit per candidate by the child's symbol.
  always_comb begin
    for (int sym = 0; sym < NSYM; sym++) begin
      sym_over[sym] = SUM_W'(wcopy[sym]) > headroom_after_x;
    end
  end

  // The root's check in the start cycle reads the bank directly: the copies are latched from
  // the same read at that edge, and checked from the experiment's first cycle on. As for the
  // children, every symbol is compared beside the read of node 0's header, and the root's
  // symbol only selects the answer.
  always_comb begin
    for (int sym = 0; sym < NSYM; sym++) begin
      root_sym_over[sym] = SUM_W'(bank.rd_weight[sym]) > ctl.budget;
    end
  end
  assign root_over_budget = root_sym_over[bank.rd_sym];

  // ---------------------------------------------------------------- main read port
  // Node 0 of the active pointer in IDLE (the experiment latches that pointer in its start
  // cycle), the current node of the latched bank otherwise; never an address from y_data.
  assign bank.rd_bank = (state == S_IDLE) ? bank.active_bank : exp_bank;
  assign bank.rd_node = (state == S_IDLE) ? '0 : cur_node;

  // ---------------------------------------------------------------- successor prefetch
  // In the entry cycle slot y of the current node (slot 0 for every y at a sync node, so the
  // response-accept select needs no sync mux) names the node candidate port y reads.
  logic [NRESP-1:0][1:0] slot_kind;
  logic [NRESP-1:0][VAL_W-1:0] slot_value;
  logic [NRESP-1:0] slot_par;
  logic [NRESP-1:0] slot_in_range;
  logic [NRESP-1:0] slot_over;

  always_comb begin
    for (int resp = 0; resp < NRESP; resp++) begin
      if (hdr_sync) begin
        slot_kind[resp]  = bank.rd_kind[0];
        slot_value[resp] = bank.rd_value[0];
        slot_par[resp]   = bank.rd_br_par[0];
      end else begin
        slot_kind[resp]  = bank.rd_kind[resp];
        slot_value[resp] = bank.rd_value[resp];
        slot_par[resp]   = bank.rd_br_par[resp];
      end
      bank.cand_node[resp] = slot_value[resp][NODE_W-1:0];
      // The walker does not rely on VALIDATE for its own safety: a CHILD naming a node out of
      // range or not above the current one (a back arc) ends in NO_MATCH, so node indices rise
      // along every path and an experiment applies at most NODES symbols.
      slot_in_range[resp] = ({1'b0, slot_value[resp]} < NODES_LIMIT) &&
          (slot_value[resp][NODE_W-1:0] > cur_node);
      slot_over[resp] = sym_over[bank.cand_sym[resp]];
    end
  end

  // Loaded only in the entry cycle and held until the response, so an upset that lands in the
  // bank after this read does not reach this experiment.
  always_ff @(posedge clk) begin
    if (entry_cycle) begin
      cand_kind <= slot_kind;
      cand_value <= slot_value;
      cand_br_par <= slot_par;
      cand_in_range <= slot_in_range;
      cand_used <= bank.cand_used;
      cand_sync <= bank.cand_sync;
      cand_sym <= bank.cand_sym;
      cand_hdr_par <= bank.cand_hdr_par;
      cand_over <= slot_over;
    end
    if (start) begin
      wcopy <= bank.rd_weight;
      wcopy_par <= bank.rd_weight_par;
      ycopy <= bank.rd_yalpha;
      ycopy_par <= bank.rd_yalpha_par;
    end
  end

  // ---------------------------------------------------------------- response select
  // The response-accept cycle: y_data, the alphabet copy's bit, one 2^Y_W-to-1 select of
  // registered candidates, the state decision. Each candidate's slot parity is computed from its
  // registers beside the select, not after it.
  logic [NRESP-1:0] cand_slot_fault;
  logic sel_legal;
  logic [1:0] sel_kind;
  logic [VAL_W-1:0] sel_value;
  logic [NODE_W-1:0] sel_child;
  logic sel_in_range;
  logic sel_used;
  logic sel_sync;
  logic [X_W-1:0] sel_sym;
  logic sel_hdr_par;
  logic sel_over;
  logic sel_slot_fault;

  always_comb begin
    for (int resp = 0; resp < NRESP; resp++) begin
      cand_slot_fault[resp] = ^{cand_kind[resp], cand_value[resp], cand_br_par[resp]};
    end
  end

  assign sel_legal = ycopy[y_data];
  assign sel_kind = cand_kind[y_data];
  assign sel_value = cand_value[y_data];
  assign sel_child = sel_value[NODE_W-1:0];
  assign sel_in_range = cand_in_range[y_data];
  assign sel_used = cand_used[y_data];
  assign sel_sync = cand_sync[y_data];
  assign sel_sym = cand_sym[y_data];
  assign sel_hdr_par = cand_hdr_par[y_data];
  assign sel_over = cand_over[y_data];
  assign sel_slot_fault = cand_slot_fault[y_data];

  // ---------------------------------------------------------------- parity checks
  // Copies: every weight and the alphabet, in every cycle of the experiment. Header: from the
  // header registers, in the entry cycle and in CHECK. Branch slots: as the main port returns
  // them, in the entry cycle (every slot, also at a sync node: WR_NODE wrote them all).
  logic copy_fault;
  logic hdr_fault;
  logic slots_fault;
  logic parity_error;  // BANK_ERROR is decided in this cycle
  logic wait_x_bank_error;  // in S_WAIT_X: a copy, or in the entry cycle the node, fails

  always_comb begin
    copy_fault = ^{ycopy, ycopy_par};
    for (int sym = 0; sym < NSYM; sym++) begin
      copy_fault = copy_fault || ^{wcopy[sym], wcopy_par[sym]};
    end
    slots_fault = 1'b0;
    for (int resp = 0; resp < NRESP; resp++) begin
      slots_fault = slots_fault || ^{bank.rd_kind[resp], bank.rd_value[resp], bank.rd_br_par[resp]};
    end
  end

  assign hdr_fault = ^{hdr_used, hdr_sync, hdr_sym, hdr_par};
  assign wait_x_bank_error = copy_fault || (entry_cycle && (hdr_fault || slots_fault));

  // ---------------------------------------------------------------- verdict decode
  // Each waiting state has its own end decision, so the entry cycle's slot check (S_WAIT_X) and
  // the response select (S_WAIT_Y) reach only the registers of their own state.
  logic wait_x_end;  // S_WAIT_X ends in a verdict at this edge
  logic wait_y_end;  // S_WAIT_Y ends in a verdict at this edge
  logic wait_y_bank_error;
  logic [2:0] wait_y_status;
  logic [VAL_W-1:0] wait_y_leaf;
  logic check_bank_error;
  logic verdict_made;  // an experiment ends in a verdict at this edge
  logic [2:0] verdict_status;
  logic [VAL_W-1:0] verdict_leaf;

  assign wait_x_end = wait_x_bank_error || timer_expired;
  assign check_bank_error = copy_fault || hdr_fault;

  // The alphabet first (also at a sync node), then the selected slot's parity, then the branch.
  // A CHILD out of range or not above the current node is a NONE branch.
  always_comb begin
    wait_y_end = 1'b0;
    wait_y_bank_error = 1'b0;
    wait_y_status = ST_TIMEOUT;
    wait_y_leaf = VAL_W'(cur_node);
    if (copy_fault) begin
      wait_y_end = 1'b1;
      wait_y_bank_error = 1'b1;
      wait_y_status = ST_BANK_ERROR;
    end else if (resp_accept) begin
      if (!sel_legal) begin
        wait_y_end = 1'b1;
        wait_y_status = ST_ILLEGAL_Y;
      end else if (sel_slot_fault) begin
        wait_y_end = 1'b1;
        wait_y_bank_error = 1'b1;
        wait_y_status = ST_BANK_ERROR;
      end else if (sel_kind == KIND_LEAF) begin
        wait_y_end = 1'b1;
        wait_y_status = ST_OK;
        wait_y_leaf = VAL_W'(sel_value[LABEL_W-1:0]);
      end else if ((sel_kind != KIND_CHILD) || !sel_in_range) begin
        wait_y_end = 1'b1;
        wait_y_status = ST_NO_MATCH;
      end
    end else if (timer_expired) begin
      wait_y_end = 1'b1;
    end
  end

  always_comb begin
    verdict_made   = 1'b0;
    verdict_status = end_status;
    verdict_leaf   = end_leaf;
    parity_error   = 1'b0;
    unique case (state)
      S_WAIT_X: begin
        verdict_made   = wait_x_end;
        verdict_status = wait_x_bank_error ? ST_BANK_ERROR : ST_TIMEOUT;
        verdict_leaf   = VAL_W'(cur_node);
        parity_error   = wait_x_bank_error;
      end
      S_WAIT_Y: begin
        verdict_made   = wait_y_end;
        verdict_status = wait_y_status;
        verdict_leaf   = wait_y_leaf;
        parity_error   = wait_y_bank_error;
      end
      S_CHECK: begin
        // The decided verdict (NO_MATCH or BUDGET) stands unless the node or a copy fails.
        verdict_made = 1'b1;
        if (check_bank_error) begin
          verdict_status = ST_BANK_ERROR;
          verdict_leaf   = VAL_W'(cur_node);
          parity_error   = 1'b1;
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
    hdr_used_next = hdr_used;
    hdr_sync_next = hdr_sync;
    hdr_sym_next = hdr_sym;
    hdr_par_next = hdr_par;
    x_valid_next = x_valid_q;
    x_data_next = x_data_q;
    end_status_next = end_status;
    end_leaf_next = end_leaf;

    unique case (state)
      S_IDLE: begin
        if (start) begin
          exp_bank_next = bank.active_bank;
          headroom_next = ctl.budget;
          cur_node_next = '0;
          weight_sum_next = '0;
          steps_next = '0;
          end_leaf_next = '0;
          hdr_used_next = bank.rd_used;
          hdr_sync_next = bank.rd_sync;
          hdr_sym_next = bank.rd_sym;
          hdr_par_next = bank.rd_hdr_par;
          // The symbol, the timer and the decided status are loaded whatever the root's checks
          // say (CHECK reads only the status), so only x_valid and the state wait for them.
          x_data_next = bank.rd_sym;
          timer_next = TIMER_FIRST;
          end_status_next = bank.rd_used ? ST_BUDGET : ST_NO_MATCH;
          // A validated bank always has its root; an unused one ends in NO_MATCH after CHECK.
          if (!bank.rd_used || root_over_budget) begin
            state_next = S_CHECK;
          end else begin
            x_valid_next = 1'b1;
            state_next   = S_WAIT_X;
          end
        end else if ((run_stops && want_summary) || zero_summary) begin
          state_next = S_SUMMARY;
        end
      end

      S_WAIT_X: begin
        // A symbol taken in the last cycle, or in the cycle a parity error ends the experiment,
        // still counts, but its response is stray. Withdrawing an untaken x is the one drop the
        // x stream allows. The verdict fields and the timer are loaded in every cycle here (they
        // are read only after a verdict, or reloaded on entry), so of this state's registers
        // only x_valid and the state wait for the entry cycle's slot check.
        if (x_taken) begin
          weight_sum_next = weight_sum + SUM_W'(x_weight);
          headroom_next = headroom_after_x;
          steps_next = steps + STEP_W'(1);
        end
        timer_next = timer + TIMER_FIRST;
        end_status_next = wait_x_bank_error ? ST_BANK_ERROR : ST_TIMEOUT;
        end_leaf_next = VAL_W'(cur_node);
        x_valid_next = x_valid_q && !x_taken && !wait_x_end;
        if (wait_x_end) begin
          state_next = S_VERDICT;
        end else if (x_taken) begin
          state_next = S_WAIT_Y;
        end
      end

      S_WAIT_Y: begin
        timer_next = timer + TIMER_FIRST;
        if (wait_y_end) begin
          // A quiet RUN does not offer an OK verdict: the cycle it would take is skipped, or,
          // when it ends the RUN with a SUMMARY to send, the SUMMARY is offered in its place.
          end_status_next = wait_y_status;
          end_leaf_next   = wait_y_leaf;
          if (run_quiet && (wait_y_status == ST_OK)) begin
            state_next = ((repeats_cont == '0) && want_summary) ? S_SUMMARY : S_SKIP;
          end else begin
            state_next = S_VERDICT;
          end
        end else if (resp_accept) begin
          // A CHILD in range and above the current node: enter it, or for an unused child or
          // one over budget check its header in S_CHECK first (cur_node names the child then).
          cur_node_next = sel_child;
          hdr_used_next = sel_used;
          hdr_sync_next = sel_sync;
          hdr_sym_next  = sel_sym;
          hdr_par_next  = sel_hdr_par;
          if (!sel_used) begin
            end_status_next = ST_NO_MATCH;
            end_leaf_next = VAL_W'(cur_node);
            state_next = S_CHECK;
          end else if (sel_over) begin
            end_status_next = ST_BUDGET;
            end_leaf_next = VAL_W'(sel_child);
            state_next = S_CHECK;
          end else begin
            x_data_next  = sel_sym;
            x_valid_next = 1'b1;
            timer_next   = TIMER_FIRST;
            state_next   = S_WAIT_X;
          end
        end
      end

      S_CHECK: begin
        // Always ends in its verdict: the one decided (NO_MATCH or BUDGET, never OK) or
        // BANK_ERROR.
        if (check_bank_error) begin
          end_status_next = ST_BANK_ERROR;
          end_leaf_next   = VAL_W'(cur_node);
        end
        state_next = S_VERDICT;
      end

      S_VERDICT: begin
        if (verdict.ready) begin
          state_next = (run_stops && want_summary) ? S_SUMMARY : S_IDLE;
        end
      end

      S_SKIP: begin
        state_next = (run_stops && want_summary) ? S_SUMMARY : S_IDLE;
      end

      S_SUMMARY: begin
        if (verdict.ready) begin
          state_next = S_IDLE;
        end
      end

      default: begin
        state_next = S_IDLE;
      end
    endcase
  end

  // ---------------------------------------------------------------- RUN bookkeeping
  always_comb begin
    repeats_next = repeats_avail;
    if (start) begin
      // Both decrements are formed before period_tmr's start selects one.
      repeats_next = run_begin ? (begin_count - RUN_W'(1)) : (repeats_cont - RUN_W'(1));
    end else if (run_stops) begin
      repeats_next = '0;
    end
  end

  always_comb begin
    run_quiet_next = run_quiet;
    run_periodic_next = run_periodic;
    run_cut_next = run_cut_q;
    exp_index_next = exp_index;
    if (run_begin) begin
      run_quiet_next = begin_quiet;
      run_periodic_next = begin_periodic;
      run_cut_next = 1'b0;
      exp_index_next = '0;
    end
    if (abort_cut || (boundary && cancel_now) || zero_summary) begin
      run_cut_next = 1'b1;
    end
    if (start) begin
      exp_index_next = run_begin ? RUN_W'(1) : (exp_index + RUN_W'(1));
    end
  end

  // The all-zero SUMMARY of an ABORTed check counts as a RUN in progress until it is taken, so
  // run_idle stays low and busy high while it is held.
  always_comb begin
    run_active_next = run_active || run_begin || zero_summary;
    if (run_end) begin
      run_active_next = 1'b0;
    end
  end

  // busy covers the whole RUN, including the IDLE cycles between its experiments, up to the
  // RUN's last word taken, and every cycle the periodic check is active.
  assign busy_next = run_active_next || per.active;

  // Set at the edge a non-OK verdict is made, shown or not; a clear at the same edge loses.
  assign fail_next = (fail_q && !ctl.fail_clr) || (verdict_made && (verdict_status != ST_OK));

  always_comb begin
    sum_completed_next = sum_completed;
    sum_non_ok_next = sum_non_ok;
    sum_first_status_next = sum_first_status;
    sum_first_leaf_next = sum_first_leaf;
    if (run_begin || zero_summary) begin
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

  // ---------------------------------------------------------------- trace decode
  // A step closes when its response is accepted, or when the experiment ends after the step's
  // symbol was taken (in S_WAIT_Y, or in S_WAIT_X in the cycle the symbol is taken).
  logic step_close;
  assign step_close = ((state == S_WAIT_Y) && (resp_accept || wait_y_end)) ||
      ((state == S_WAIT_X) && wait_x_end && x_taken);

  // ---------------------------------------------------------------- registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
      exp_bank <= BANK_A;
      headroom <= '0;
      cur_node <= '0;
      weight_sum <= '0;
      steps <= '0;
      timer <= '0;
      hdr_used <= 1'b0;
      hdr_sync <= 1'b0;
      hdr_sym <= '0;
      hdr_par <= 1'b0;
      x_valid_q <= 1'b0;
      x_data_q <= '0;
      y_ready_q <= 1'b1;
      end_status <= ST_OK;
      end_leaf <= '0;
      run_active <= 1'b0;
      run_quiet <= 1'b0;
      run_periodic <= 1'b0;
      run_cut_q <= 1'b0;
      repeats_left <= '0;
      exp_index <= '0;
      sum_completed <= '0;
      sum_non_ok <= '0;
      sum_first_status <= ST_OK;
      sum_first_leaf <= '0;
      busy_q <= 1'b0;
      fail_q <= 1'b0;
      stray_count <= '0;
      exp_start_q <= 1'b0;
      exp_end_q <= 1'b0;
      step_valid_q <= 1'b0;
      step_node_q <= '0;
      step_x_q <= '0;
      step_y_q <= '0;
      step_has_y_q <= 1'b0;
    end else begin
      state <= state_next;
      exp_bank <= exp_bank_next;
      headroom <= headroom_next;
      cur_node <= cur_node_next;
      weight_sum <= weight_sum_next;
      steps <= steps_next;
      timer <= timer_next;
      hdr_used <= hdr_used_next;
      hdr_sync <= hdr_sync_next;
      hdr_sym <= hdr_sym_next;
      hdr_par <= hdr_par_next;
      x_valid_q <= x_valid_next;
      x_data_q <= x_data_next;
      y_ready_q <= 1'b1;
      end_status <= end_status_next;
      end_leaf <= end_leaf_next;
      run_active <= run_active_next;
      run_quiet <= run_quiet_next;
      run_periodic <= run_periodic_next;
      run_cut_q <= run_cut_next;
      repeats_left <= repeats_next;
      exp_index <= exp_index_next;
      sum_completed <= sum_completed_next;
      sum_non_ok <= sum_non_ok_next;
      sum_first_status <= sum_first_status_next;
      sum_first_leaf <= sum_first_leaf_next;
      busy_q <= busy_next;
      fail_q <= fail_next;
      stray_count <= stray_next;
      exp_start_q <= start;
      exp_end_q <= verdict_made;
      step_valid_q <= step_close;
      if (step_close) begin
        step_node_q  <= cur_node;
        step_x_q     <= x_data_q;
        step_y_q     <= resp_accept ? y_data : '0;
        step_has_y_q <= resp_accept;
      end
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
  // The bank's flag is cleared at the edge the BANK_ERROR verdict is made.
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

  // run_idle: no RUN in progress and no word held, so a period's start would begin a RUN now.
  assign per.run_idle = (state == S_IDLE) && !run_active;
  assign per.run_end = run_end;
  assign per.run_failed = failed_now;
  assign per.run_cut = run_cut_q || abort_cut || (boundary && cancel_now);

  // Trace records, all from registers: the verdict fields hold in the cycle after the verdict.
  assign trace.exp_start = exp_start_q;
  assign trace.step_valid = step_valid_q;
  assign trace.step_node = step_node_q;
  assign trace.step_x = step_x_q;
  assign trace.step_y = step_y_q;
  assign trace.step_has_y = step_has_y_q;
  assign trace.exp_end = exp_end_q;
  assign trace.end_status = end_status;
  assign trace.end_leaf = end_leaf;
  assign trace.end_weight_sum = weight_sum;
  assign trace.end_steps = steps;
  assign trace.end_index = exp_index;

  // The edge fail is set at: the verdict decision, not its offer.
  assign evt.verdict_fail = verdict_made && (verdict_status != ST_OK);

endmodule

// walker_chk: bound assertions of walker: x and word stream rules, one verdict per started
// experiment, bank isolation and the swap boundary, response ordering, the timeout boundary, the
// candidate registers against the entry-cycle reads, BANK_ERROR and CHECK timing, the checked
// copies, the validated-bank start rule, fail, quiet RUN and SUMMARY, RUN bookkeeping and the
// RUN of n, the rising node index, the period_tmr and trace handshakes and legal state. A bench
// that deposits an upset into the candidate registers or the copies increments cand_upset_count
// or copy_upset_count.
module walker_chk
  import twig_seq_pkg::*;
#(
    parameter int X_W = 2,
    parameter int Y_W = 2,
    parameter int NODES = 32,
    parameter int W_W = 4,
    parameter int LABEL_W = 5,
    parameter int RUN_W = 8,
    parameter int TIMEOUT_CYC = 256,
    localparam int NODE_W = $clog2(NODES),
    localparam int VAL_W = (NODE_W > LABEL_W) ? NODE_W : LABEL_W,
    localparam int NRESP = 2 ** Y_W,
    localparam int NSYM = 2 ** X_W
) (
    input logic clk,
    input logic rst_n,
    input logic x_valid,
    input logic x_ready,
    input logic [X_W-1:0] x_data,
    input logic y_valid,
    input logic y_ready,
    input logic busy,
    input logic fail,
    input logic run_start,
    input logic [RUN_W-1:0] run_count,
    input logic run_quiet,
    input logic abort,
    input logic fail_clr,
    input logic [$clog2(NODES*(2**W_W-1)+1)-1:0] budget,
    input logic ctl_busy,
    input logic [1:0] ctl_state,
    input logic [RUN_W-1:0] repeats_left,
    input logic [6:0] stray_count,
    input logic ctl_fail,
    input logic bank_err_evt,
    input logic rd_bank,
    input logic [NODE_W-1:0] rd_node,
    input logic rd_used,
    input logic [X_W-1:0] rd_sym,
    input logic rd_sync,
    input logic rd_hdr_par,
    input logic [NRESP-1:0][1:0] rd_kind,
    input logic [NRESP-1:0][VAL_W-1:0] rd_value,
    input logic [NRESP-1:0] rd_br_par,
    input logic [NSYM-1:0][W_W-1:0] rd_weight,
    input logic [NSYM-1:0] rd_weight_par,
    input logic [NRESP-1:0] rd_yalpha,
    input logic rd_yalpha_par,
    input logic active_bank,
    input logic active_validated,
    input logic swap_pending,
    input logic walker_idle,
    input logic bank_err,
    input logic verdict_valid,
    input logic verdict_ready,
    input logic [31:0] verdict_data,
    input logic st_idle,
    input logic st_wait_x,
    input logic st_wait_y,
    input logic st_check,
    input logic st_verdict,
    input logic st_skip,
    input logic st_summary,
    input logic exp_bank,
    input logic [$clog2(NODES+1)-1:0] steps,
    input logic [$clog2(TIMEOUT_CYC+1)-1:0] timer,
    input logic start,
    input logic resp_accept,
    input logic [Y_W-1:0] y_data,
    input logic [NRESP-1:0][NODE_W-1:0] cand_node,
    input logic [NRESP-1:0] cand_port_used,
    input logic [NRESP-1:0] cand_port_sync,
    input logic [NRESP-1:0][X_W-1:0] cand_port_sym,
    input logic [NRESP-1:0] cand_port_hdr_par,
    input logic [NODE_W-1:0] cur_node,
    input logic [NRESP-1:0][1:0] cand_kind,
    input logic [NRESP-1:0][VAL_W-1:0] cand_value,
    input logic [NRESP-1:0] cand_br_par,
    input logic [NRESP-1:0] cand_in_range,
    input logic [NRESP-1:0] cand_used,
    input logic [NRESP-1:0] cand_sync,
    input logic [NRESP-1:0][X_W-1:0] cand_sym,
    input logic [NRESP-1:0] cand_hdr_par,
    input logic [NRESP-1:0] cand_over,
    input logic [NSYM-1:0][W_W-1:0] wcopy,
    input logic [NSYM-1:0] wcopy_par,
    input logic [NRESP-1:0] ycopy,
    input logic ycopy_par,
    input logic run_periodic,
    input logic per_active,
    input logic per_start,
    input logic [RUN_W-1:0] per_count,
    input logic run_idle,
    input logic run_end,
    input logic exp_start,
    input logic step_valid,
    input logic exp_end,
    input logic verdict_fail
);
  localparam int STEP_W = $clog2(NODES + 1);
  localparam int SUM_W = $clog2(NODES * (2 ** W_W - 1) + 1);
  localparam logic [6:0] STRAY_MAX = 7'h7F;
  // The SUMMARY with every field 0 that ends a periodic check ABORTed between its RUNs.
  localparam logic [31:0] ZERO_SUMMARY = make_summary('0, '0, ST_OK, '0);
  // An experiment in progress must reach its verdict within this many cycles (doc/spec.rst,
  // "Invariants"): at most NODES steps of at most TIMEOUT_CYC cycles each.
  localparam int VERDICT_BOUND = NODES * (TIMEOUT_CYC + 2);

  verdict_word_t verdict_word;
  summary_word_t summary_word;
  assign verdict_word = verdict_data;
  assign summary_word = verdict_data;

  logic x_transfer;
  logic waiting;
  logic running;  // an experiment's running states: x or y wait, or the CHECK cycle
  logic stray_event;
  logic in_exp;  // an experiment is in progress: started, its verdict not yet taken or skipped
  logic is_summary;
  logic verdict_shown;  // a walker verdict (not a SUMMARY) is offered
  logic non_ok_shown;
  assign x_transfer = x_valid && x_ready;
  assign waiting = st_wait_x || st_wait_y;
  assign running = st_wait_x || st_wait_y || st_check;
  assign stray_event = y_valid && y_ready && !resp_accept;
  assign in_exp = running || st_verdict || st_skip;
  assign is_summary = verdict_word.status == ST_SUMMARY;
  assign verdict_shown = verdict_valid && !is_summary;
  assign non_ok_shown = verdict_shown && (verdict_word.status != ST_OK);

  // ---------------------------------------------------------------- reference state
  // x_pending: the current step's symbol was taken and its response not yet accepted.
  // x_count: symbols taken on x in the current experiment.
  // exp_budget: the budget in force when the current experiment started.
  // step_age: the spec's timeout count t, kept here from x_valid alone, independent of the
  //           walker's own counter: 1 in the first cycle x is valid for a step.
  // verdict_wait: cycles of the current experiment without a verdict.
  // entered: the cycle before was the entry of a node (start, or a response accepted), whose
  //          entry the read port showed then (ent_*).
  // run_is_quiet, summaries: the current RUN is quiet; SUMMARY words it has offered.
  logic x_pending;
  logic [STEP_W-1:0] x_count;
  logic [SUM_W-1:0] exp_budget;
  logic x_valid_prev;
  int step_age_q;
  int step_age;
  int verdict_wait;
  // entered: the cycle before was the start or a response accept, so this is a node's entry
  //          cycle if x is valid; ent_node and ent_hdr_bad: the node entered or decided on there
  //          and the parity of its header as the walker got it (root: the start read; child:
  //          the candidate port's read in the parent's entry cycle).
  logic entered;
  logic [NODE_W-1:0] ent_node;
  logic ent_hdr_bad;
  logic ent_sync;
  // Captures of the entry cycle: what the bank returned for each candidate (cap_*), valid until
  // the next start; cand_upset_q: a deposit into a candidate since that entry cycle.
  logic cap_valid;
  logic [NRESP-1:0][1:0] cap_kind;
  logic [NRESP-1:0][VAL_W-1:0] cap_value;
  logic [NRESP-1:0] cap_br_par;
  logic [NRESP-1:0] cap_in_range;
  logic [NRESP-1:0] cap_used;
  logic [NRESP-1:0] cap_sync;
  logic [NRESP-1:0][X_W-1:0] cap_sym;
  logic [NRESP-1:0] cap_hdr_par;
  logic [NRESP-1:0] cap_over;
  logic [NRESP-1:0] cap_child;  // a CHILD slot naming a node in range: its header is meaningful
  // The copies as the bank returned them at the start, and the weight sum applied since.
  logic [NSYM-1:0][W_W-1:0] start_weight;
  logic [NSYM-1:0] start_weight_par;
  logic [NRESP-1:0] start_yalpha;
  logic start_yalpha_par;
  logic [SUM_W+1:0] sum_q;
  int cand_upset_count = 0;
  int copy_upset_count = 0;
  int cand_upset_seen;
  int copy_upset_seen;
  logic cand_upset_q;
  logic copy_upset_q;
  logic run_is_quiet;
  int summaries;
  logic st_summary_prev;
  logic summary_taken;
  // run_n: the n of the RUN word; run_cut: the RUN may lose experiments (periodic, an ABORT, or
  // the active bank not validated in one of its cycles); run_words: its verdict words taken,
  // SUMMARY excluded (at most 2^RUN_W-1 in a RUN that is not periodic).
  logic [RUN_W-1:0] run_n;
  logic run_cut;
  logic [RUN_W:0] run_words;

  logic copies_bad;  // a weight copy or the alphabet copy fails its parity check
  logic slot_bad_now;  // a branch slot on the main port fails its parity check
  logic first_cycle;  // the entry cycle of a node: its x is valid
  logic fault_sure;  // a parity fault the walker must find at the end of this entry cycle
  logic fault_none;  // no parity fault, and no deposit that could hide one
  logic [NRESP-1:0][1:0] port_kind;  // slot y as the candidates take it (slot 0 at a sync node)
  logic [NRESP-1:0][VAL_W-1:0] port_value;
  logic [NRESP-1:0] port_br_par;
  logic [NRESP-1:0][SUM_W+1:0] port_over_sum;
  logic [NRESP-1:0] cand_slot_bad;  // a candidate register's slot fails its parity check
  logic [NRESP-1:0] cap_hdr_bad;
  logic [Y_W-1:0] sel;
  logic cand_upset_any;
  logic [VAL_W-1:0] sel_value;
  logic [X_W-1:0] sel_sym;
  logic copy_upset_any;

  always_comb begin
    copies_bad = ^{ycopy, ycopy_par};
    for (int sym = 0; sym < NSYM; sym++) copies_bad |= ^{wcopy[sym], wcopy_par[sym]};
    slot_bad_now = 1'b0;
    for (int resp = 0; resp < NRESP; resp++)
    slot_bad_now |= ^{rd_kind[resp], rd_value[resp], rd_br_par[resp]};
    for (int resp = 0; resp < NRESP; resp++) begin
      port_kind[resp] = ent_sync ? rd_kind[0] : rd_kind[resp];
      port_value[resp] = ent_sync ? rd_value[0] : rd_value[resp];
      port_br_par[resp] = ent_sync ? rd_br_par[0] : rd_br_par[resp];
      port_over_sum[resp] = sum_q + (SUM_W + 2)'(start_weight[x_data]) +
          (SUM_W + 2)'(start_weight[cand_port_sym[resp]]);
      cand_slot_bad[resp] = ^{cand_kind[resp], cand_value[resp], cand_br_par[resp]};
      cap_hdr_bad[resp] = ^{cap_used[resp], cap_sync[resp], cap_sym[resp], cap_hdr_par[resp]};
    end
  end

  assign sel = y_data;
  assign sel_value = cand_value[sel];
  assign sel_sym = cand_sym[sel];
  assign first_cycle = entered && st_wait_x;
  // A deposit into a candidate may make the walker's copy of a header differ from the read.
  assign cand_upset_any = cand_upset_q || (cand_upset_count != cand_upset_seen);
  assign copy_upset_any = copy_upset_q || (copy_upset_count != copy_upset_seen);
  assign fault_sure = !cand_upset_any && (ent_hdr_bad || slot_bad_now || copies_bad);
  assign fault_none = !cand_upset_any && !ent_hdr_bad && !slot_bad_now && !copies_bad;

  assign step_age = (x_valid && !x_valid_prev) ? 1 : step_age_q + 1;
  assign summary_taken = verdict_valid && verdict_ready && is_summary;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x_pending <= 1'b0;
      x_count <= '0;
      exp_budget <= '0;
      x_valid_prev <= 1'b0;
      step_age_q <= 0;
      verdict_wait <= 0;
      entered <= 1'b0;
      ent_node <= '0;
      ent_hdr_bad <= 1'b0;
      ent_sync <= 1'b0;
      cap_valid <= 1'b0;
      sum_q <= '0;
      cand_upset_q <= 1'b0;
      copy_upset_q <= 1'b0;
      run_is_quiet <= 1'b0;
      summaries <= 0;
      st_summary_prev <= 1'b0;
      run_n <= '0;
      run_cut <= 1'b0;
      run_words <= '0;
    end else begin
      if (x_transfer) begin
        x_pending <= 1'b1;
      end else if (resp_accept || st_verdict) begin
        x_pending <= 1'b0;
      end
      if (start) begin
        exp_budget <= budget;
        x_count <= '0;
      end else if (x_transfer) begin
        x_count <= x_count + STEP_W'(1);
      end
      x_valid_prev <= x_valid;
      step_age_q <= waiting ? step_age : 0;
      verdict_wait <= running ? verdict_wait + 1 : 0;
      entered <= start || resp_accept;
      if (start) begin
        ent_node <= '0;
        ent_hdr_bad <= ^{rd_used, rd_sync, rd_sym, rd_hdr_par};
        ent_sync <= rd_sync;
        start_weight <= rd_weight;
        start_weight_par <= rd_weight_par;
        start_yalpha <= rd_yalpha;
        start_yalpha_par <= rd_yalpha_par;
        sum_q <= '0;
        cap_valid <= 1'b0;
      end else if (resp_accept) begin
        // The node the response selects, entered or decided on in CHECK.
        ent_node <= NODE_W'(cap_value[sel]);
        ent_hdr_bad <= cap_hdr_bad[sel];
        ent_sync <= cap_sync[sel];
      end
      if (x_transfer) sum_q <= sum_q + (SUM_W + 2)'(start_weight[x_data]);
      if (first_cycle) begin
        cap_valid <= 1'b1;
        for (int resp = 0; resp < NRESP; resp++) begin
          cap_kind[resp] <= port_kind[resp];
          cap_value[resp] <= port_value[resp];
          cap_br_par[resp] <= port_br_par[resp];
          cap_in_range[resp] <= ({1'b0, port_value[resp]} < (VAL_W + 1)'(NODES)) &&
              (port_value[resp] > (VAL_W)'(ent_node));
          cap_child[resp] <= (port_kind[resp] == KIND_CHILD) &&
              ({1'b0, port_value[resp]} < (VAL_W + 1)'(NODES)) && (port_value[resp] > (VAL_W)'(ent_node));
          cap_used[resp] <= cand_port_used[resp];
          cap_sync[resp] <= cand_port_sync[resp];
          cap_sym[resp] <= cand_port_sym[resp];
          cap_hdr_par[resp] <= cand_port_hdr_par[resp];
          cap_over[resp] <= port_over_sum[resp] > (SUM_W + 2)'(exp_budget);
        end
      end
      cand_upset_seen <= cand_upset_count;
      copy_upset_seen <= copy_upset_count;
      if (cand_upset_count != cand_upset_seen) cand_upset_q <= 1'b1;
      else if (first_cycle || start) cand_upset_q <= 1'b0;
      if (copy_upset_count != copy_upset_seen) copy_upset_q <= 1'b1;
      else if (start) copy_upset_q <= 1'b0;
      if (run_start || per_start) begin
        run_is_quiet <= run_quiet || run_periodic || per_start;
        summaries <= 0;
      end else if (abort && per_active && run_idle) begin
        // The all-zero SUMMARY: ABORT of an active periodic check with no RUN in progress. An
        // ABORT that finds the walker idle otherwise (between the experiments of a RUN, or just
        // after the check has ended) makes no SUMMARY of its own.
        summaries <= 0;
      end else if (st_summary && !st_summary_prev) begin
        summaries <= summaries + 1;
      end
      st_summary_prev <= st_summary;
      // The RUN of n: a periodic RUN (a RUN word's periodic bit, or a period's start) counts as
      // cut, as a period whose verdicts are all OK and that is not its check's last sends no word.
      if (run_start) begin
        run_n <= run_count;
        run_cut <= !active_validated || run_periodic;
        run_words <= '0;
      end else if (per_start) begin
        run_cut <= 1'b1;
      end else begin
        if (abort || !active_validated) run_cut <= 1'b1;
        if (verdict_valid && verdict_ready && !is_summary) run_words <= run_words + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- streams
  // x may be withdrawn only in the cycle its step times out, or in the first cycle of a node
  // with a parity fault (BANK_ERROR).
  stream_chk #(
      .W(X_W),
      .ALLOW_DROP(1'b1)
  ) u_x_stream (
      .clk(clk),
      .rst_n(rst_n),
      .valid(x_valid),
      .ready(x_ready),
      .data(x_data),
      .drop_ok((st_wait_x && (step_age == TIMEOUT_CYC)) || (first_cycle && !fault_none) ||
               (st_wait_x && copies_bad))
  );

  stream_chk #(
      .W(32),
      .ALLOW_DROP(1'b0)
  ) u_verdict_stream (
      .clk(clk),
      .rst_n(rst_n),
      .valid(verdict_valid),
      .ready(verdict_ready),
      .data(verdict_data),
      .drop_ok(1'b0)
  );

  // ---------------------------------------------------------------- state
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(
      {st_idle, st_wait_x, st_wait_y, st_check, st_verdict, st_skip, st_summary}
  ));

  a_x_valid_only_waiting_x :
  assert property (@(posedge clk) disable iff (!rst_n) x_valid == st_wait_x);

  a_word_valid_only_verdict_or_summary :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid == (st_verdict || st_summary));

  a_summary_state_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> (is_summary == st_summary));

  // STATUS ws: running, holding a verdict, holding a SUMMARY, else idle.
  a_ctl_state_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_state == (st_verdict ? WS_VERDICT : (st_summary ? WS_SUMMARY :
      ((st_wait_x || st_wait_y || st_check) ? WS_RUNNING : WS_IDLE))));

  a_start_only_in_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> st_idle);

  a_idle_left_by_start_or_summary :
  assert property (@(posedge clk) disable iff (!rst_n) st_idle && !start |=> st_idle || st_summary);

  a_start_leaves_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> !st_idle);

  // The end of an experiment is a verdict (in a quiet RUN a skipped OK verdict, or the SUMMARY
  // where the last OK verdict would be).
  a_waiting_not_to_idle :
  assert property (@(posedge clk) disable iff (!rst_n) waiting |=> !st_idle);

  a_check_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) st_check |=> st_verdict);

  a_skip_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) st_skip |=> st_idle || st_summary);

  a_verdict_taken_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_verdict && verdict_ready |=> st_idle || st_summary);

  a_summary_taken_ends :
  assert property (@(posedge clk) disable iff (!rst_n) summary_taken |=> st_idle && (!busy || $past(
      per_active
  )));

  // ---------------------------------------------------------------- one verdict per experiment
  a_one_experiment_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> in_exp);

  a_verdict_in_bounded_time :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_wait <= VERDICT_BOUND);

  // Within an experiment the node index only rises: a CHILD not above the current node ends in
  // NO_MATCH whatever the bank holds, so an experiment visits at most NODES nodes.
  a_node_rises :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      running
  ) && running |-> cur_node >= $past(
      cur_node
  ));

  a_verdict_word_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> (verdict_word.rtype == RTYPE_VERDICT) &&
      (verdict_word.status inside {ST_OK, ST_NO_MATCH, ST_ILLEGAL_Y, ST_TIMEOUT, ST_BUDGET,
                                   ST_BANK_ERROR, ST_SUMMARY}));

  // steps counts exactly the symbols the target took, and so does the verdict.
  a_steps_count_taken_symbols :
  assert property (@(posedge clk) disable iff (!rst_n) in_exp |-> steps == x_count);

  a_verdict_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_shown |-> verdict_word.steps == R_STEPS_W'(x_count));

  // Symbols are applied only within the budget taken at the start.
  a_verdict_sum_within_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_shown |-> verdict_word.weight_sum <= R_SUM_W'(exp_budget));

  // Every verdict but OK names the node where the experiment ended.
  a_verdict_node_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      non_ok_shown |-> verdict_word.leaf < R_LEAF_W'(NODES));

  a_steps_bound :
  assert property (@(posedge clk) disable iff (!rst_n) steps <= STEP_W'(NODES));

  // ---------------------------------------------------------------- responses
  a_response_after_x_taken :
  assert property (@(posedge clk) disable iff (!rst_n) resp_accept |-> x_pending);

  a_one_symbol_per_response :
  assert property (@(posedge clk) disable iff (!rst_n) x_transfer |-> !x_pending);

  a_response_is_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) resp_accept |-> y_valid && y_ready);

  a_waited_response_taken :
  assert property (@(posedge clk) disable iff (!rst_n) st_wait_y && y_valid |-> resp_accept);

  a_y_ready_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n) y_ready);

  a_stray_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      stray_event && (stray_count != STRAY_MAX) |=> stray_count == $past(
      stray_count
  ) + 7'd1);

  a_stray_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !stray_event || (stray_count == STRAY_MAX) |=> $stable(
      stray_count
  ));

  // ---------------------------------------------------------------- timeout
  a_timer_is_step_age :
  assert property (@(posedge clk) disable iff (!rst_n) waiting |-> int'(timer) == step_age);

  a_step_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n) waiting |-> step_age <= TIMEOUT_CYC);

  a_timeout_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting && (step_age == TIMEOUT_CYC) && !resp_accept
      |=> st_verdict && (verdict_word.status == ST_TIMEOUT));

  a_no_early_timeout :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting && (step_age < TIMEOUT_CYC) && !resp_accept && !(first_cycle && !fault_none) &&
      !copies_bad |=> waiting);

  // ---------------------------------------------------------------- parity checks
  // A parity fault in an entered node's copy, its weight or the alphabet ends the experiment
  // in BANK_ERROR at that node at the end of the node's first cycle; without one, no verdict.
  a_entry_read_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> rd_node == '0);

  a_bank_error_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_cycle && fault_sure |=> st_verdict && (verdict_word.status == ST_BANK_ERROR) &&
      (verdict_word.leaf == R_LEAF_W'(ent_node)));

  a_no_bank_error_without_fault :
  assert property (@(posedge clk) disable iff (!rst_n) first_cycle && fault_none |=> !st_verdict);

  // A CHECK cycle decides on the node read at entry: a header fault is BANK_ERROR there.
  a_check_header_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_check && ent_hdr_bad |=> (verdict_word.status == ST_BANK_ERROR) &&
      (verdict_word.leaf == R_LEAF_W'(ent_node)));

  a_check_outcomes :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_check |=> verdict_word.status inside {ST_NO_MATCH, ST_BUDGET, ST_BANK_ERROR});

  a_check_error_needs_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_check && !ent_hdr_bad && !copies_bad && !cand_upset_any
      |=> verdict_word.status != ST_BANK_ERROR);

  // The checked copies: as the bank returned them at the start, unless deposited into; a copy
  // that fails parity in any running cycle ends the experiment in BANK_ERROR at that edge.
  a_copies_as_read_at_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      (st_wait_x || st_wait_y || st_check) && !copy_upset_any |-> (wcopy == start_weight) &&
      (wcopy_par == start_weight_par) && (ycopy == start_yalpha) &&
      (ycopy_par == start_yalpha_par));

  a_copy_fault_ends_experiment :
  assert property (@(posedge clk) disable iff (!rst_n)
      (st_wait_x || st_wait_y || st_check) && copies_bad |=> st_verdict &&
      (verdict_word.status == ST_BANK_ERROR));

  // ---------------------------------------------------------------- candidates
  // Each candidate register equals, field by field, what the bank returned for it in its node's
  // entry cycle, in every cycle after that up to the response, unless a deposit hit it; its
  // header fields and the over decision are compared for a CHILD slot in range only (the spec:
  // meaningful for CHILD only).
  for (genvar resp = 0; resp < NRESP; resp++) begin : g_cand
    a_cand_slot_as_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        (st_wait_x || st_wait_y) && !first_cycle && cap_valid && !cand_upset_any
        |-> (cand_kind[resp] == cap_kind[resp]) && (cand_value[resp] == cap_value[resp]) &&
        (cand_br_par[resp] == cap_br_par[resp]) && (cand_in_range[resp] == cap_in_range[resp]));

    a_cand_header_as_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        (st_wait_x || st_wait_y) && !first_cycle && cap_valid && !cand_upset_any &&
        cap_child[resp] |-> (cand_used[resp] == cap_used[resp]) &&
        (cand_sync[resp] == cap_sync[resp]) && (cand_sym[resp] == cap_sym[resp]) &&
        (cand_hdr_par[resp] == cap_hdr_par[resp]) && (cand_over[resp] == cap_over[resp]));

    // In the entry cycle candidate port y names the node slot y names, for a CHILD in range.
    a_cand_port_names_child :
    assert property (@(posedge clk) disable iff (!rst_n)
        first_cycle && (port_kind[resp] == KIND_CHILD) && ({1'b0, port_value[resp]} < (VAL_W + 1)'(NODES))
        |-> cand_node[resp] == NODE_W'(port_value[resp]));
  end

  // A selected candidate whose slot fails parity (the response legal in the alphabet copy) ends
  // the experiment in BANK_ERROR at the current node at the accept edge.
  a_cand_slot_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
      resp_accept && ycopy[sel] && !copies_bad && cand_slot_bad[sel] |=> st_verdict &&
      (verdict_word.status == ST_BANK_ERROR) && (verdict_word.leaf == R_LEAF_W'($past(
      cur_node
  ))));

  // The accept decision is the selected candidate's: a good LEAF ends OK with its label, a good
  // CHILD in range, used and within budget is entered with the candidate's symbol.
  a_accept_leaf_from_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      resp_accept && ycopy[sel] && !copies_bad && !cand_slot_bad[sel] &&
      (cand_kind[sel] == KIND_LEAF) |=> !st_wait_x && !st_wait_y && !st_check &&
      (!st_verdict || ((verdict_word.status == ST_OK) && (verdict_word.leaf == R_LEAF_W'($past(
      sel_value
  ))))));

  a_accept_child_from_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      resp_accept && ycopy[sel] && !copies_bad && !cand_slot_bad[sel] &&
      (cand_kind[sel] == KIND_CHILD) && cand_in_range[sel] && cand_used[sel] && !cand_over[sel]
      |=> st_wait_x && (cur_node == NODE_W'($past(
      sel_value
  ))) && (x_data == $past(
      sel_sym
  )));

  // The response-accept cycle reads no bank: the main port addresses node 0 of the active bank
  // in IDLE and the current node of the latched bank otherwise, and while a response is awaited
  // neither it nor any candidate port moves unless the bank does, whatever y_data does (the benches drive y_data with
  // noise in every cycle without y_valid). This checks that the addresses come from registers;
  // that the select after y_data reads only registers is the spec's structure, checked here
  // through the accept properties above, not proved.
  a_main_port_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_idle ? ((rd_node == '0) && (rd_bank == active_bank)) :
      ((rd_node == cur_node) && (rd_bank == exp_bank)));

  a_ports_still_while_waiting_y :
  assert property (@(posedge clk) disable iff (!rst_n) st_wait_y && $past(
      st_wait_y
  ) |-> $stable(
      rd_node
  ) && $stable(
      rd_bank
  ));

  // The candidate ports may follow the main port's slots (an upset of the bank there), never
  // the response.
  a_cand_ports_still_while_waiting_y :
  assert property (@(posedge clk) disable iff (!rst_n) st_wait_y && $past(
      st_wait_y
  ) && $stable(
      rd_kind
  ) && $stable(
      rd_value
  ) |-> $stable(
      cand_node
  ));

  // ---------------------------------------------------------------- period_tmr, trace, irq
  a_run_idle_is_idle :
  assert property (@(posedge clk) disable iff (!rst_n) run_idle |-> st_idle && !verdict_valid);

  a_per_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) per_start |-> run_idle && !run_start);

  a_run_end_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) run_end |=> !run_end);

  a_exp_start_follows_start :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> exp_start);

  a_exp_start_only_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) exp_start |-> $past(start));

  a_exp_start_not_with_end :
  assert property (@(posedge clk) disable iff (!rst_n) exp_start |-> !exp_end);

  a_step_only_in_experiment :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid |-> !st_idle || $past(!st_idle));

  a_verdict_fail_sets_fail :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_fail |=> fail);

  // bank_err strobes in the cycle whose edge registers BANK_ERROR, and only then.
  a_bank_err_is_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_err |=> st_verdict && (verdict_word.status == ST_BANK_ERROR));

  a_bank_error_has_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_shown && (verdict_word.status == ST_BANK_ERROR) && !$past(
      st_verdict
  ) |-> $past(
      bank_err
  ));

  a_bank_err_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) bank_err |=> !bank_err);

  a_bank_err_evt_with_bank_err :
  assert property (@(posedge clk) disable iff (!rst_n) bank_err_evt |-> bank_err || $past(
      bank_err
  ));

  a_bank_err_evt_follows :
  assert property (@(posedge clk) disable iff (!rst_n) bank_err && !bank_err_evt |=> bank_err_evt);

  // ---------------------------------------------------------------- bank isolation and swap
  // The read port addresses the active pointer in IDLE and the latched bank otherwise; with the
  // swap held off during experiments both are always the active bank.
  a_rd_bank_is_active :
  assert property (@(posedge clk) disable iff (!rst_n) in_exp || st_idle |-> rd_bank == active_bank);

  a_exp_bank_is_active :
  assert property (@(posedge clk) disable iff (!rst_n) in_exp |-> exp_bank == active_bank);

  a_exp_bank_constant :
  assert property (@(posedge clk) disable iff (!rst_n) in_exp |=> !in_exp || $stable(exp_bank));

  a_no_start_while_swap_pending :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !swap_pending);

  // No experiment starts on a bank that is not validated.
  a_start_needs_validated :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> active_validated);

  a_walker_idle_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) st_idle && !start |-> walker_idle);

  a_walker_not_idle_in_experiment :
  assert property (@(posedge clk) disable iff (!rst_n) in_exp || start |-> !walker_idle);

  // $past(rst_n): a one-cycle reset may move the pointer back to bank A behind a running walker.
  a_pointer_moves_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$stable(
      active_bank
  ) |-> $past(
      walker_idle
  ));

  // ---------------------------------------------------------------- fail
  // Rises with a verdict other than OK, falls only at fail_clr (not at the edge of such a
  // verdict); a non-OK verdict is always shown, so its first cycle sees fail high.
  a_fail_port :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_fail == fail);

  a_fail_falls_only_by_clear :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && fail && !fail_clr |=> fail);

  a_fail_rises_with_non_ok :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      fail
  ) && fail |-> non_ok_shown && !$past(
      st_verdict
  ));

  a_non_ok_sets_fail :
  assert property (@(posedge clk) disable iff (!rst_n) non_ok_shown && !$past(st_verdict) |-> fail);

  a_fail_reset :
  assert property (@(posedge clk) !rst_n |=> !fail);

  // ---------------------------------------------------------------- quiet RUN and SUMMARY
  a_quiet_no_ok_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && run_is_quiet && verdict_shown |-> verdict_word.status != ST_OK);

  a_summary_only_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid && is_summary |-> run_is_quiet);

  a_one_summary :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_summary && !st_summary_prev |-> summaries == 0);

  // The RUN ends (busy falls) after exactly one SUMMARY if quiet, none otherwise.
  a_run_end_summary_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      busy
  ) && !busy |-> summaries == (run_is_quiet ? 1 : 0));

  a_word_within_run :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid |-> busy);

  // A RUN of n that no ABORT and no lost validation cut short makes n verdicts: a loud RUN has
  // offered n verdict words when busy falls, a quiet one's SUMMARY counts n completed.
  a_run_offers_n :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      busy
  ) && !busy && !run_cut && !run_is_quiet |-> run_words == {1'b0, run_n});

  a_quiet_run_counts_n :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && summary_taken && !run_cut && run_is_quiet |-> summary_word.completed == R_COUNT_W'(run_n));

  // ABORT while the periodic check is active and no RUN is in progress sends the all-zero
  // SUMMARY, the check's end word; with no check active and no RUN it has no effect.
  a_abort_between_periods_summary :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort && per_active && run_idle |=> st_summary && (verdict_data == ZERO_SUMMARY));

  a_abort_idle_no_effect :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort && !per_active && run_idle |=> st_idle);

  // ---------------------------------------------------------------- RUN bookkeeping
  // cmd_rx sends run_start only while busy is low.
  a_run_start_when_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) run_start |-> !busy);

  a_busy_covers_run :
  assert property (@(posedge clk) disable iff (!rst_n) !per_active && !$past(
      per_active
  ) |-> busy == (!st_idle || (repeats_left != '0)));

  a_ctl_busy_is_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_busy == busy);

  a_run_start_loads_repeats :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_start && active_validated && !swap_pending |=> repeats_left == ($past(
      run_count
  ) - RUN_W'($past(
      start
  ))));

  // period_tmr's start loads the period's n in the same way, also when the first experiment
  // cannot start in its cycle (a swap pending, or the active bank not validated).
  a_per_start_loads_repeats :
  assert property (@(posedge clk) disable iff (!rst_n) per_start |=> repeats_left == ($past(
      per_count
  ) - RUN_W'($past(
      start
  ))));

  a_start_takes_one_repeat :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && !run_start && !per_start |=> repeats_left == $past(
      repeats_left
  ) - RUN_W'(1));

  a_abort_clears_repeats :
  assert property (@(posedge clk) disable iff (!rst_n) abort && !run_start |=> repeats_left == '0);

  // Repeats change only by a start, a RUN word or period_tmr's start (either begins a RUN and
  // loads its n), ABORT, or their cancellation on a bank that is not validated.
  a_repeats_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !start && !run_start && !per_start && !abort |=> $stable(
      repeats_left
  ) || ((repeats_left == '0) && !$past(
      active_validated
  )));

  // ---------------------------------------------------------------- coverage
  c_bank_error_first_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) first_cycle && fault_sure);
  c_bank_error_x_taken :
  cover property (@(posedge clk) disable iff (!rst_n) first_cycle && fault_sure && x_ready);
  c_check_bank_error :
  cover property (@(posedge clk) disable iff (!rst_n) st_check && ent_hdr_bad);
  c_quiet_skip :
  cover property (@(posedge clk) disable iff (!rst_n) st_skip);
  c_summary :
  cover property (@(posedge clk) disable iff (!rst_n) summary_taken);
  c_fail_clr_against_verdict :
  cover property (@(posedge clk) disable iff (!rst_n) fail_clr && bank_err);
  c_fail_cleared :
  cover property (@(posedge clk) disable iff (!rst_n) fail_clr && fail);
  c_abort_at_boundary :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort && st_idle && (repeats_left != '0) && !swap_pending && active_validated);
endmodule

bind walker walker_chk #(
    .X_W(X_W),
    .Y_W(Y_W),
    .NODES(NODES),
    .W_W(W_W),
    .LABEL_W(LABEL_W),
    .RUN_W(RUN_W),
    .TIMEOUT_CYC(TIMEOUT_CYC)
) u_walker_chk (
    .clk(clk),
    .rst_n(rst_n),
    .x_valid(x_valid),
    .x_ready(x_ready),
    .x_data(x_data),
    .y_valid(y_valid),
    .y_ready(y_ready),
    .busy(busy),
    .fail(fail),
    .run_start(ctl.run_start),
    .run_count(ctl.run_count),
    .run_quiet(ctl.run_quiet),
    .abort(ctl.run_abort),
    .fail_clr(ctl.fail_clr),
    .budget(ctl.budget),
    .ctl_busy(ctl.busy),
    .ctl_state(ctl.state),
    .repeats_left(ctl.repeats_left),
    .stray_count(ctl.stray_count),
    .ctl_fail(ctl.fail),
    .bank_err_evt(ctl.bank_err_evt),
    .rd_bank(bank.rd_bank),
    .rd_node(bank.rd_node),
    .rd_used(bank.rd_used),
    .rd_sym(bank.rd_sym),
    .rd_sync(bank.rd_sync),
    .rd_hdr_par(bank.rd_hdr_par),
    .rd_kind(bank.rd_kind),
    .rd_value(bank.rd_value),
    .rd_br_par(bank.rd_br_par),
    .rd_weight(bank.rd_weight),
    .rd_weight_par(bank.rd_weight_par),
    .rd_yalpha(bank.rd_yalpha),
    .rd_yalpha_par(bank.rd_yalpha_par),
    .active_bank(bank.active_bank),
    .active_validated(bank.active_validated),
    .swap_pending(bank.swap_pending),
    .walker_idle(bank.walker_idle),
    .bank_err(bank.bank_err),
    .verdict_valid(verdict.valid),
    .verdict_ready(verdict.ready),
    .verdict_data(verdict.data),
    .st_idle(state == S_IDLE),
    .st_wait_x(state == S_WAIT_X),
    .st_wait_y(state == S_WAIT_Y),
    .st_check(state == S_CHECK),
    .st_verdict(state == S_VERDICT),
    .st_skip(state == S_SKIP),
    .st_summary(state == S_SUMMARY),
    .exp_bank(exp_bank),
    .steps(steps),
    .timer(timer),
    .start(start),
    .resp_accept(resp_accept),
    .y_data(y_data),
    .cand_node(bank.cand_node),
    .cand_port_used(bank.cand_used),
    .cand_port_sync(bank.cand_sync),
    .cand_port_sym(bank.cand_sym),
    .cand_port_hdr_par(bank.cand_hdr_par),
    .cur_node(cur_node),
    .cand_kind(cand_kind),
    .cand_value(cand_value),
    .cand_br_par(cand_br_par),
    .cand_in_range(cand_in_range),
    .cand_used(cand_used),
    .cand_sync(cand_sync),
    .cand_sym(cand_sym),
    .cand_hdr_par(cand_hdr_par),
    .cand_over(cand_over),
    .wcopy(wcopy),
    .wcopy_par(wcopy_par),
    .ycopy(ycopy),
    .ycopy_par(ycopy_par),
    .run_periodic(ctl.run_periodic),
    .per_active(per.active),
    .per_start(per.start),
    .per_count(per.count),
    .run_idle(per.run_idle),
    .run_end(per.run_end),
    .exp_start(trace.exp_start),
    .step_valid(trace.step_valid),
    .exp_end(trace.exp_end),
    .verdict_fail(evt.verdict_fail)
);

// tb_walker: unit bench of the walker. A tree_bank model holds two trees with parity bits and
// validated flags and serves the main and candidate ports, a table-driven Mealy target answers on
// x/y with planned stalls and latencies, a cmd_rx-side driver sends RUN, ABORT, CLEAR_FAIL, budget
// and swaps, a period_tmr-side driver and a trace sink play the walker's 2.0 partners, a sink takes
// words with random ready. A reference walker written from doc/spec.rst predicts every word.
module tb_walker #(
    parameter int X_W = 2,
    parameter int Y_W = 2,
    parameter int NODES = 32,
    parameter int W_W = 4,
    parameter int LABEL_W = 5,
    parameter int RUN_W = 8,
    parameter int TIMEOUT_CYC = 256
);
  import twig_seq_pkg::*;
  import tb_unit_pkg::*;

  localparam int NODE_W = $clog2(NODES);
  localparam int VAL_W = (NODE_W > LABEL_W) ? NODE_W : LABEL_W;
  localparam int SUM_W = $clog2(NODES * (2 ** W_W - 1) + 1);
  localparam int NRESP = 2 ** Y_W;
  localparam int NSYM = 2 ** X_W;
  localparam int WMAX = 2 ** W_W - 1;
  localparam int BUDGET_MAX = 2 ** SUM_W - 1;
  localparam int MSTATES = 6;
  localparam int STRAY_MAX = 127;
  // Every experiment reaches its verdict within this many cycles (doc/spec.rst, "Invariants").
  localparam int VERDICT_BOUND = NODES * (TIMEOUT_CYC + 2);
  // A SUMMARY that does not follow a skipped OK verdict is valid within this many cycles of the
  // point where the RUN ends (the specification fixes only that it is the RUN's last word).
  localparam int SUMMARY_WINDOW = 3;

  tb_clk_rst_if #(.WATCHDOG_CYC(5_000_000)) cr ();

  logic clk;
  logic rst_n;
  logic x_valid;
  logic x_ready;
  logic [X_W-1:0] x_data;
  logic y_valid;
  logic y_ready;
  logic [Y_W-1:0] y_data;
  logic busy;
  logic fail_out;

  assign clk   = cr.clk;
  assign rst_n = cr.rst_n;

  ctl_walk_if #(
      .NODES(NODES),
      .W_W  (W_W),
      .RUN_W(RUN_W)
  ) cw ();

  walk_bank_if #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W)
  ) wb ();

  word_stream_if vs ();

  walk_per_if #(.RUN_W(RUN_W)) wp ();

  walk_trace_if #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W),
      .RUN_W(RUN_W)
  ) wt ();

  irq_evt_if ev_if ();

  walker #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W),
      .RUN_W(RUN_W),
      .TIMEOUT_CYC(TIMEOUT_CYC)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .x_valid(x_valid),
      .x_ready(x_ready),
      .x_data(x_data),
      .y_valid(y_valid),
      .y_ready(y_ready),
      .y_data(y_data),
      .busy(busy),
      .fail(fail_out),
      .ctl(cw.walker),
      .bank(wb.walker),
      .verdict(vs.src),
      .per(wp.walker),
      .trace(wt.walker),
      .evt(ev_if.walker)
  );

  // ================================================================ tree_bank model
  // Stored bits of both banks. A parity bit is the XOR of its item as written; *_flip marks an
  // item whose stored bits no longer match it (a single-bit upset), so its parity check fails.
  int b_used[2][NODES];
  bit b_written[2][NODES];  // written since the last CLEAR: its slots hold stored bits
  int b_sym[2][NODES];
  int b_sync[2][NODES];
  bit b_hflip[2][NODES];
  int b_kind[2][NODES][NRESP];
  int b_value[2][NODES][NRESP];
  bit b_bflip[2][NODES][NRESP];
  int b_weight[2][NSYM];
  bit b_wflip[2][NSYM];
  int b_yalpha[2];
  bit b_aflip[2];
  bit b_valid[2];  // validated flags
  logic active_q;  // the active pointer
  logic swap_req;  // held by the cmd_rx-side driver until the flip
  int swap_count;
  int swap_cycle;  // cycle of the last flip edge
  int bank_err_count;

  // Branch slots of unused nodes are not reset: noise that changes every cycle.
  logic [NRESP-1:0][1:0] noise_kind;
  logic [NRESP-1:0][VAL_W-1:0] noise_value;
  logic [NRESP-1:0] noise_par;

  function automatic logic par_of(input int value, input int width);
    logic result = 1'b0;
    for (int i = 0; i < width; i++) result ^= 1'((value >> i) & 1);
    return result;
  endfunction

  always_comb begin
    int bank;
    int node;
    bank = int'(wb.rd_bank);
    node = int'(wb.rd_node);
    wb.rd_used = 1'(b_used[bank][node]);
    wb.rd_sym = X_W'(b_sym[bank][node]);
    wb.rd_sync = 1'(b_sync[bank][node]);
    wb.rd_hdr_par = par_of((b_used[bank][node] << (X_W + 1)) | (b_sync[bank][node] << X_W) |
                           b_sym[bank][node], X_W + 2) ^ b_hflip[bank][node];
    for (int r = 0; r < NRESP; r++) begin
      if (b_used[bank][node] != 0 || b_written[bank][node]) begin
        wb.rd_kind[r] = 2'(b_kind[bank][node][r]);
        wb.rd_value[r] = VAL_W'(b_value[bank][node][r]);
        wb.rd_br_par[r] = par_of((b_kind[bank][node][r] << VAL_W) | b_value[bank][node][r],
                                 VAL_W + 2) ^ b_bflip[bank][node][r];
      end else begin
        wb.rd_kind[r]   = noise_kind[r];
        wb.rd_value[r]  = noise_value[r];
        wb.rd_br_par[r] = noise_par[r];
      end
    end
    for (int s = 0; s < NSYM; s++) begin
      wb.rd_weight[s] = W_W'(b_weight[bank][s]);
      wb.rd_weight_par[s] = par_of(b_weight[bank][s], W_W) ^ b_wflip[bank][s];
    end
    wb.rd_yalpha = NRESP'(b_yalpha[bank]);
    wb.rd_yalpha_par = par_of(b_yalpha[bank], NRESP) ^ b_aflip[bank];
    // Candidate header ports: the header of the node each one names, on the same bank.
    for (int r = 0; r < NRESP; r++) begin
      int cand;
      cand = int'(wb.cand_node[r]);
      if (cand < NODES) begin
        wb.cand_used[r] = 1'(b_used[bank][cand]);
        wb.cand_sym[r] = X_W'(b_sym[bank][cand]);
        wb.cand_sync[r] = 1'(b_sync[bank][cand]);
        wb.cand_hdr_par[r] = par_of(
          (b_used[bank][cand] << (X_W + 1)) | (b_sync[bank][cand] << X_W) | b_sym[bank][cand],
          X_W + 2
        ) ^ b_hflip[bank][cand];
      end else begin
        wb.cand_used[r] = 1'b0;
        wb.cand_sym[r] = '0;
        wb.cand_sync[r] = 1'b0;
        wb.cand_hdr_par[r] = 1'b0;
      end
    end
  end
  assign wb.active_bank = active_q;
  assign wb.swap_pending = swap_req;
  assign wb.active_validated = b_valid[active_q];

  // Parity faults of stored items as the model holds them now.
  function automatic bit hdr_bad(input int bk, input int node);
    return b_hflip[bk][node];
  endfunction

  function automatic bit slots_bad(input int bk, input int node);
    bit bad = 1'b0;
    for (int r = 0; r < NRESP; r++) bad |= b_bflip[bk][node][r];
    return bad;
  endfunction

  function automatic bit table_bad(input int bk);
    bit bad = b_aflip[bk];
    for (int s = 0; s < NSYM; s++) bad |= b_wflip[bk][s];
    return bad;
  endfunction

  // ================================================================ target: Mealy machine + plans
  // One plan per presented symbol, in order: x_ready low for sx cycles of x_valid, then the
  // response lat cycles after x was taken (1 = the next cycle); mute: no response; yforce >= 0
  // replaces the table's output; stray_at_take: an extra response in the cycle x is taken.
  typedef struct {
    int sx;
    int lat;
    bit mute;
    int yforce;
    bit stray_at_take;
    int stray_y;
  } plan_t;

  plan_t plans[int];
  bit be_plan[int];  // plans of steps that end in BANK_ERROR in their first cycle
  bit plan_random;  // missing plans are drawn at random (else: always-ready, latency 1)
  int pr_stall_pct;  // random plans: share of steps with an x stall
  int pr_max_stall;
  int pr_max_lat;
  int pr_timeout_permille;  // share of steps that time out (x hang, mute, late)
  int pr_boundary_permille;  // share of steps answered exactly at t = TIMEOUT_CYC
  int pr_illegal_pct;  // share of steps answered with a random, possibly illegal, value
  int pr_stray_take_pct;

  int m_next[MSTATES][NSYM];
  int m_out[MSTATES][NSYM];
  int tgt_state;

  function automatic plan_t default_plan();
    plan_t plan;
    plan.sx = 0;
    plan.lat = 1;
    plan.mute = 1'b0;
    plan.yforce = -1;
    plan.stray_at_take = 1'b0;
    plan.stray_y = 0;
    return plan;
  endfunction

  function automatic plan_t get_plan(input int idx);
    plan_t plan;
    int timeout_kind;
    if (plans.exists(idx)) return plans[idx];
    plan = default_plan();
    if (!plan_random) return plan;
    if ($urandom_range(0, 99) < pr_stall_pct) plan.sx = $urandom_range(1, pr_max_stall);
    plan.lat = $urandom_range(1, pr_max_lat);
    if ($urandom_range(0, 999) < pr_timeout_permille) begin
      timeout_kind = pick(3);
      case (timeout_kind)
        0: plan.sx = TIMEOUT_CYC + $urandom_range(0, 3);  // x never taken
        1: plan.mute = 1'b1;  // no response
        // late: t = T+1 or T+2 (at least one cycle after x is taken, the earliest response)
        2: plan.lat = (TIMEOUT_CYC > plan.sx) ? TIMEOUT_CYC - plan.sx + $urandom_range(0, 1) : 1;
        default: begin  // x taken at t = T: the response cannot be in time
          plan.sx  = TIMEOUT_CYC - 1;
          plan.lat = 1;
        end
      endcase
    end else if ($urandom_range(0, 999) < pr_boundary_permille && plan.sx + 2 <= TIMEOUT_CYC) begin
      // Accepted at t = T: in time. A response comes one cycle after x is taken at the earliest,
      // so this needs x taken by t = T-1.
      plan.lat = TIMEOUT_CYC - plan.sx - 1;
    end
    if ($urandom_range(0, 99) < pr_illegal_pct) plan.yforce = $urandom_range(0, NRESP - 1);
    if (plan.sx >= 1 && plan.sx < TIMEOUT_CYC && $urandom_range(0, 99) < pr_stray_take_pct) begin
      plan.stray_at_take = 1'b1;
      plan.stray_y = $urandom_range(0, NRESP - 1);
    end
    plans[idx] = plan;
    return plan;
  endfunction

  // ================================================================ reference walker
  int ex_x[NODES+1];  // symbols presented, in order
  int ex_node[NODES+1];  // node of each presented step
  int ex_sync[NODES+1];  // its sync flag as the walker entered it (start read or candidate)
  int ex_sum_before[NODES+1];  // weight sum before each presented step's symbol
  int ex_nx;
  int ex_steps;  // symbols applied
  logic [31:0] ex_word;
  bit ex_fast;  // every step always-ready with latency 1
  int ex_status;
  int ex_leaf;
  int ex_sum;
  bit ex_check;  // the verdict follows a CHECK cycle (a node decided on, not entered)
  bit ex_be_last;  // the last presented step ends in BANK_ERROR in its node's first cycle
  bit ex_be_taken;  // ... and its x was taken in that cycle
  bit ex_cand_be;  // the last step ends in BANK_ERROR from its selected candidate's slot
  // The copies of the weights and the alphabet taken at the start of the current experiment.
  int ex_wcopy[NSYM];
  int ex_acopy;
  // Deposits into the walker's candidate registers during the current experiment, by the step
  // position of the node whose candidates they hit: a mask over the candidates y. dep_used marks
  // a header deposit that flipped the candidate's used bit.
  int dep_slot[int];
  int dep_hdr[int];
  int dep_used[int];

  function automatic bit dep_has(input int dep[int], input int pos, input int resp);
    if (!dep.exists(pos)) return 1'b0;
    return 1'((dep[pos] >> resp) & 1);
  endfunction

  // One experiment on bank bk from node 0, with the budget and target state at its start,
  // consuming plans from idx on. Returns the next plan index. Reads follow doc/spec.rst, "walker":
  // the weights, the alphabet and the root header at the start; a node's branch slots and the
  // headers its CHILD slots name in that node's entry cycle (set_view places the upsets that
  // landed during the experiment before or after each read).
  function automatic int ref_predict(input int bk, input int budget, input int mstate,
                                     input int idx);
    int node = 0;
    int pos = 0;
    int sum = 0;
    int steps = 0;
    int status = -1;
    int leaf = 0;
    bit copies_bad;
    int h_used;
    int h_sym;
    int h_sync;
    bit h_bad;
    ex_nx = 0;
    ex_fast = 1'b1;
    ex_check = 1'b0;
    ex_be_last = 1'b0;
    ex_be_taken = 1'b0;
    ex_cand_be = 1'b0;
    set_view(0);
    for (int s = 0; s < NSYM; s++) ex_wcopy[s] = b_weight[bk][s];
    ex_acopy = b_yalpha[bk];
    copies_bad = table_bad(bk);
    h_used = b_used[bk][0];
    h_sym = b_sym[bk][0];
    h_sync = b_sync[bk][0];
    h_bad = hdr_bad(bk, 0);
    // The root is decided on in the start cycle: unused or over budget, it is not entered and
    // one CHECK cycle looks at its header and the copies.
    if (h_used == 0 || ex_wcopy[h_sym] > budget) begin
      ex_check = 1'b1;
      if (h_bad || copies_bad) status = int'(ST_BANK_ERROR);
      else status = (h_used == 0) ? int'(ST_NO_MATCH) : int'(ST_BUDGET);
      leaf = 0;
    end
    while (status < 0) begin
      int sym;
      int weight;
      int resp;
      int br;
      int kind;
      int value;
      plan_t plan;
      set_view(pos);
      // Entered node: its x is presented; its first cycle checks the header it was entered with,
      // its slots as the main port returns them, and the copies.
      sym = h_sym;
      weight = ex_wcopy[sym];
      plan = get_plan(idx);
      if (plan.sx != 0 || plan.lat != 1 || plan.mute) ex_fast = 1'b0;
      ex_x[ex_nx] = sym;
      ex_node[ex_nx] = node;
      ex_sync[ex_nx] = h_sync;
      ex_sum_before[ex_nx] = sum;
      ex_nx++;
      if (h_bad || copies_bad || slots_bad(bk, node)) begin
        be_plan[idx] = 1'b1;
        idx++;
        ex_be_last = 1'b1;
        if (plan.sx == 0) begin  // taken in that cycle: applied, its response is stray
          ex_be_taken = 1'b1;
          sum += weight;
          steps++;
          mstate = m_next[mstate][sym];
        end
        status = int'(ST_BANK_ERROR);
        leaf   = node;
        break;
      end
      idx++;
      if (plan.sx >= TIMEOUT_CYC) begin
        status = int'(ST_TIMEOUT);
        leaf   = node;
        break;
      end
      sum += weight;
      steps++;
      resp   = (plan.yforce >= 0) ? plan.yforce : m_out[mstate][sym];
      mstate = m_next[mstate][sym];
      if (plan.mute || plan.sx + 1 + plan.lat > TIMEOUT_CYC) begin
        status = int'(ST_TIMEOUT);
        leaf   = node;
        break;
      end
      if (((ex_acopy >> resp) & 1) == 0) begin
        status = int'(ST_ILLEGAL_Y);
        leaf   = node;
        break;
      end
      // The selected candidate's slot is checked again from its register.
      if (dep_has(dep_slot, pos, resp)) begin
        ex_cand_be = 1'b1;
        status = int'(ST_BANK_ERROR);
        leaf = node;
        break;
      end
      br = (h_sync != 0) ? 0 : resp;
      kind = b_kind[bk][node][br];
      value = b_value[bk][node][br];
      case (kind)
        int'(KIND_CHILD): begin
          if (value >= NODES || value <= node) begin
            // Not in range: NO_MATCH here at once, no child header decides it.
            status = int'(ST_NO_MATCH);
            leaf   = node;
          end else begin
            int c_used = b_used[bk][value];
            int c_sym = b_sym[bk][value];
            int c_sync = b_sync[bk][value];
            bit c_bad = hdr_bad(bk, value);
            if (dep_has(dep_hdr, pos, resp)) begin
              c_bad = 1'b1;
              if (dep_has(dep_used, pos, resp)) c_used ^= 1;
            end
            if (c_used == 0 || sum + ex_wcopy[c_sym] > budget) begin
              // Decided on, not entered: CHECK on its header from the candidate.
              ex_check = 1'b1;
              if (c_bad) begin
                status = int'(ST_BANK_ERROR);
                leaf   = value;
              end else begin
                status = (c_used == 0) ? int'(ST_NO_MATCH) : int'(ST_BUDGET);
                leaf   = (c_used == 0) ? node : value;
              end
            end else begin
              node = value;
              pos++;
              h_used = c_used;
              h_sym  = c_sym;
              h_sync = c_sync;
              h_bad  = c_bad;
            end
          end
        end
        int'(KIND_LEAF): begin
          status = int'(ST_OK);
          leaf   = value;
        end
        default: begin
          status = int'(ST_NO_MATCH);
          leaf   = node;
        end
      endcase
    end
    set_view(NODES + 2);
    ex_status = status;
    ex_leaf   = leaf;
    ex_steps  = steps;
    ex_sum    = sum;
    ex_word   = make_verdict(3'(status), 8'(leaf), 13'(sum), 6'(steps));
    return idx;
  endfunction

  // ================================================================ clock, monitor, target
  typedef enum int {
    MS_IDLE,   // no RUN
    MS_GAP,    // between two experiments of a RUN (the cycle a repeat may start)
    MS_FIRST,  // this cycle must show the expected event (x of the next step, or the verdict)
    MS_XW,     // x valid, not yet taken
    MS_YW,     // x taken, waiting for the response
    MS_CHECK,  // CHECK cycle on a node decided on but not entered
    MS_VRD,    // verdict valid, not yet taken
    MS_SUMW,   // the RUN has ended: its SUMMARY is due
    MS_SUM     // SUMMARY valid, not yet taken
  } mon_state_t;

  localparam bit EV_X = 1'b0;
  localparam bit EV_V = 1'b1;

  mon_state_t ms;
  bit ev;
  int step_index;  // step of the current experiment
  int wait_count;  // the specification's timeout count t
  int rep;  // experiments of the RUN not yet started
  bit quiet;  // the current RUN is quiet
  bit busy_exp;
  int busy_dc_until;  // busy is not compared up to this cycle (a RUN ended by a flag)
  int start_cycle;
  int verdict_first_cycle;
  bit verdict_seen;
  logic [31:0] held_verdict;
  logic [31:0] held_summary;
  int ref_idx;  // next plan index of the reference
  int tgt_idx;  // next plan index of the target
  int cycle;
  int exp_started;
  int verdicts;
  int summaries;
  int status_seen[8];
  int worst_excess[3];  // verdict cycle - start - 2 * steps: entered / CHECK / first-cycle error
  int fast_count;
  int max_steps_seen;
  int stray_exp;
  int y_total;
  int y_resp_count;
  int stray_by_kind[8];  // idle, gap, x wait, x-take cycle, verdict, CHECK, SUMMARY, after error
  int quiet_cycles;
  int reset_count;
  int verdict_bank[$];  // bank of each experiment, for the swap tests
  int run_first_exp;  // experiments and verdicts before the current RUN
  int run_first_verdict;
  bit dir_jitter;  // directed response plans get random x stalls and latencies
  int flips_in_experiment;
  // Quiet RUN bookkeeping, and the SUMMARY it is due.
  int run_completed;
  int run_non_ok;
  int run_first_status;
  int run_first_leaf;
  int sum_wait;
  int worst_sum_wait;
  int run_words;  // words the current RUN has offered and had taken
  // fail and the bank-error strobes.
  bit fail_exp;
  bit evt_pending;
  int evt_deadline;
  int fail_rise_count;
  int fail_clr_lost_count;  // fail_clr strobes at the edge of a non-OK verdict
  int gap_cycles[$];  // cycles from a verdict taken to the next repeat's first x

  // Target state (the drv_* registers are what the DUT sees in the next cycle).
  bit tg_active;
  int tg_xwait;
  plan_t tg_plan;
  int tg_win_lo;
  int tg_win_hi;
  int tg_resp_cycle;
  int tg_resp_y;
  int tg_resp_kind;  // 1 in-time response, 2 late or stray response
  int tg_stray_cycle;
  int tg_stray_y;
  logic drv_y_valid;
  logic [Y_W-1:0] drv_y_data;
  int drv_y_kind;  // 0 none, 1 in-time response, 2 late response, 3 stray
  int drv_xwait;
  int drv_sx;
  logic drv_idle_ready;
  int p_stray;  // percent of free cycles with an injected stray response
  int p_idle_ready;
  int p_vready;
  int vready_mode;  // 0 random, 1 forced low, 2 forced high
  int last_taken_cycle;
  bit trace;  // +trace: one line per cycle

  // Trace port expectations, by the cycle they are due in (doc/spec.rst, "walker", trace port).
  typedef struct {
    bit start;
    bit step;
    int node;
    int x;
    int y;
    bit has_y;
    bit fin;
    int status;
    int leaf;
    int sum;
    int steps;
    int index;
  } trace_due_t;
  trace_due_t trace_due[int];
  int trace_steps_seen;
  int trace_ends_seen;
  bit x_open;  // the current step's symbol was taken and its response not yet accepted
  int run_total;  // experiments the current RUN was started with
  int run_exp_index;  // index of the current experiment in its RUN, 1 for the first
  bit periodic;  // the current RUN is periodic (quiet, SUMMARY only if failed or last)
  bit run_end_due;  // run_end is due in this cycle
  // A loud RUN whose repeats are cancelled (the active bank not validated) may end at the edge
  // that takes its last verdict or at the boundary after it.
  bit run_end_early_ok;
  bit run_end_early_seen;
  int run_end_count;
  // Candidate registers as the bank held their sources in the entry cycle of step cap_step.
  int cap_step;
  int cap_cycle;
  int cap_node;
  int cap_kind[NRESP];
  int cap_value[NRESP];
  int cap_par[NRESP];
  int cap_in_range[NRESP];
  int cap_used[NRESP];
  int cap_sync[NRESP];
  int cap_sym[NRESP];
  int cap_hpar[NRESP];
  int cap_over[NRESP];
  int cand_dep_mask;  // candidates deposited into during this step: not compared
  int cand_checks;
  bit copy_end_req;  // a copy of the weights or the alphabet was upset in this cycle
  int per_dc_until;  // busy is not compared up to this cycle (a periodic check's edges)
  bit periodic_test;  // the bench plays an active period_tmr
  bit active_seen;

  assign y_valid = drv_y_valid;
  assign y_data  = drv_y_data;
  assign x_ready = x_valid ? (drv_xwait >= drv_sx) : drv_idle_ready;

  // A uniform draw from 0..highest.
  function automatic int pick(input int highest);
    return $urandom_range(0, highest);
  endfunction

  function automatic void fail(input string msg);
    error($sformatf("[walker cycle %0d] %s", cycle, msg));
  endfunction

  function automatic string vstr(input logic [31:0] word);
    verdict_word_t verdict;
    summary_word_t summary;
    verdict = word;
    summary = word;
    if (verdict.status == ST_SUMMARY)
      return $sformatf(
          "{SUMMARY completed %0d non_ok %0d fstat %0d fleaf %0d}",
          summary.completed,
          summary.non_ok,
          summary.first_status,
          summary.first_leaf
      );
    return $sformatf(
        "{status %0d leaf %0d sum %0d steps %0d}",
        verdict.status,
        verdict.leaf,
        verdict.weight_sum,
        verdict.steps
    );
  endfunction

  function automatic logic [31:0] summary_due();
    return
        make_summary(8'(run_completed), 8'(run_non_ok), 3'(run_first_status), 8'(run_first_leaf));
  endfunction

  // What the current experiment started from, for a new prediction after an upset.
  int st_bank;
  int st_budget;
  int st_mstate;
  int st_idx;

  function automatic void start_experiment();
    st_bank = int'(active_q);
    st_budget = int'(cw.budget);
    st_mstate = tgt_state;
    st_idx = ref_idx;
    mid_upsets.delete();
    dep_slot.delete();
    dep_hdr.delete();
    dep_used.delete();
    cand_dep_mask = 0;
    cap_step = -1;
    x_open = 1'b0;
    ref_idx = ref_predict(st_bank, st_budget, st_mstate, st_idx);
    start_cycle = cycle;
    trace_due[cycle+1].start = 1'b1;
    if (last_taken_cycle > 0) gap_cycles.push_back(cycle + 1 - last_taken_cycle);
    rep--;
    step_index = 0;
    if (ex_nx == 0) ms = MS_CHECK;
    else begin
      ev = EV_X;
      ms = MS_FIRST;
    end
    verdict_seen = 1'b0;
    exp_started++;
    run_exp_index = exp_started - run_first_exp;
    flips_in_experiment = swap_count;
  endfunction

  // The RUN has ended: a quiet RUN owes its SUMMARY, any other RUN is over.
  function automatic void end_run();
    if (quiet) begin
      ms = MS_SUMW;
      sum_wait = 0;
    end else begin
      ms = MS_IDLE;
      busy_exp = 1'b0;
      run_end_due = 1'b1;
    end
  endfunction

  function automatic void step_x();
    if (x_ready) begin
      x_open = 1'b1;
      ms = MS_YW;
      if (wait_count == TIMEOUT_CYC) begin  // taken at t = T: the response cannot be in time
        ev = EV_V;
        ms = MS_FIRST;
      end
    end else if (wait_count == TIMEOUT_CYC) begin
      ev = EV_V;  // x withdrawn, TIMEOUT registered at this edge
      ms = MS_FIRST;
    end else ms = MS_XW;
  endfunction

  function automatic void verdict_taken();
    verdicts++;
    run_words++;
    verdict_bank.push_back(int'(active_q));
    last_taken_cycle = cycle;
    if (swap_count != flips_in_experiment) fail("pointer flipped during an experiment");
    if (rep > 0) begin
      ms = MS_GAP;
      run_end_early_ok = !quiet && !wb.active_validated;
      boundary_hook();
    end else end_run();
  endfunction

  function automatic void step_verdict();
    if (!verdict_seen) begin
      verdict_seen = 1'b1;
      verdict_first_cycle = cycle;
      held_verdict = vs.data;
      if (vs.data !== ex_word)
        fail($sformatf(
             "verdict %s (%h), expected %s (%h)", vstr(vs.data), vs.data, vstr(ex_word), ex_word));
    end else if (vs.data !== held_verdict) fail("verdict data changed while not taken");
    if (vs.ready) verdict_taken();
    else ms = MS_VRD;
  endfunction

  // The cycle in which the verdict is made visible (or, in a quiet RUN, would be for OK).
  function automatic void verdict_cycle(input int rep_before_abort);
    int excess;
    int kind;
    status_seen[ex_status]++;
    if (ex_steps > max_steps_seen) max_steps_seen = ex_steps;
    run_completed++;
    if (ex_status != int'(ST_OK)) begin
      if (run_non_ok == 0) begin
        run_first_status = ex_status;
        run_first_leaf   = ex_leaf;
      end
      run_non_ok++;
    end
    // Cycles from the start to the verdict: 2 per step plus one (entered node), two (CHECK),
    // or, for a BANK_ERROR in a node's first cycle, two or none as its x was taken or not.
    excess = cycle - start_cycle - 2 * ex_steps;
    kind   = ex_check ? 1 : (ex_be_last ? 2 : 0);
    if (ex_fast) begin
      int want = ex_check ? 2 : (ex_be_last ? (ex_be_taken ? 0 : 2) : 1);
      fast_count++;
      if (excess > worst_excess[kind]) worst_excess[kind] = excess;
      if (excess != want)
        fail($sformatf(
             "always-ready experiment of %0d steps, status %0d: verdict %0d cycles after start, expected %0d",
             ex_steps,
             ex_status,
             cycle - start_cycle,
             2 * ex_steps + want
             ));
    end
    if (quiet && ex_status == int'(ST_OK)) begin
      // Not offered. The last one: the SUMMARY is offered in this very cycle.
      verdicts++;
      verdict_bank.push_back(int'(active_q));
      last_taken_cycle = cycle;
      if (swap_count != flips_in_experiment) fail("pointer flipped during an experiment");
      if (rep_before_abort == 0 && periodic && run_non_ok == 0 && wp.active && !cw.run_abort) begin
        // A periodic RUN, all OK, not the last of its check: it ends without a word.
        if (vs.valid)
          fail($sformatf("periodic RUN: word %s offered at the end of an all-OK RUN", vstr(vs.data)
               ));
        ms = MS_IDLE;
        run_end_due = 1'b1;
      end else if (rep_before_abort == 0) begin
        if (!vs.valid) fail("quiet RUN: SUMMARY not offered in the cycle its OK verdict would be");
        ms = MS_SUMW;
        sum_wait = 0;
        summary_cycle();
      end else begin
        if (vs.valid)
          fail($sformatf("quiet RUN: word %s offered for an OK verdict", vstr(vs.data)));
        ms = MS_GAP;
        boundary_hook();
      end
    end else begin
      if (!vs.valid || x_valid) fail("verdict expected in this cycle (x_valid low)");
      else step_verdict();
    end
  endfunction

  function automatic void summary_cycle();
    if (ms == MS_SUMW) begin
      if (x_valid) fail("x_valid while the SUMMARY is due");
      if (!vs.valid) begin
        sum_wait++;
        if (sum_wait > SUMMARY_WINDOW)
          fatal_error($sformatf("no SUMMARY within %0d cycles of the RUN's end", SUMMARY_WINDOW));
        return;
      end
      if (sum_wait > worst_sum_wait) worst_sum_wait = sum_wait;
      held_summary = vs.data;
      if (vs.data !== summary_due())
        fail($sformatf(
             "SUMMARY %s (%h), expected %s (%h)",
             vstr(
                 vs.data
             ),
             vs.data,
             vstr(
                 summary_due()
             ),
             summary_due()
             ));
    end else if (!vs.valid || vs.data !== held_summary)
      fail("SUMMARY fell or changed before taken");
    if (vs.ready) begin
      summaries++;
      run_words++;
      ms = MS_IDLE;
      busy_exp = 1'b0;
      run_end_due = 1'b1;
    end else ms = MS_SUM;
  endfunction

  // Checks of one cycle and the reference state for the next, from the values before the edge.
  function automatic void monitor_cycle();
    bit resp_now;
    bit stray_now;
    bit in_exp;
    bit gap_cancel;
    bit made;
    bit copy_end;
    bit x_taken_now;
    int rep_before_abort;
    mon_state_t ms_before;
    resp_now = drv_y_valid && (drv_y_kind == 1);
    ms_before = ms;
    x_taken_now = x_valid && x_ready;
    copy_end = copy_end_req && (ms == MS_XW || ms == MS_YW || (ms == MS_FIRST && ev == EV_X));
    if (copy_end_req && !copy_end) fail("bench: copy upset outside a wait");
    copy_end_req = 1'b0;
    trace_cycle();
    candidate_cycle();
    stray_now = drv_y_valid && (drv_y_kind != 1);
    tb_unit_pkg::check_count++;
    if (trace)
      $display(
          "[%0d] ms %s ev %0d rep %0d q %0d | x %b/%b %0d y %b %0d | w %b/%b %h | rl %0d st %0d busy %b val %b abort %b be %b fail %b",
          cycle,
          ms.name(),
          ev,
          rep,
          quiet,
          x_valid,
          x_ready,
          x_data,
          drv_y_valid,
          drv_y_kind,
          vs.valid,
          vs.ready,
          vs.data,
          cw.repeats_left,
          cw.state,
          busy,
          wb.active_validated,
          cw.run_abort,
          wb.bank_err,
          cw.fail
      );
    in_exp = (ms == MS_FIRST) || (ms == MS_XW) || (ms == MS_YW) || (ms == MS_CHECK) ||
        (ms == MS_VRD);
    // A boundary with repeats left and the active bank not validated: the RUN ends here (the
    // walker may already have ended it at the edge that took the verdict).
    gap_cancel = (ms == MS_GAP) && (rep > 0) && !wb.active_validated;
    if (gap_cancel) busy_dc_until = cycle;

    // Levels that hold in every cycle.
    if (y_ready !== 1'b1) fail("y_ready low out of reset");
    if ($isunknown(
            {x_valid, vs.valid, busy, cw.busy, wb.walker_idle, cw.fail, fail_out, wb.bank_err}
        ))
      fail("control output unknown");
    if (wb.rd_bank !== active_q)
      fail($sformatf("rd_bank %b differs from the active bank %b", wb.rd_bank, active_q));
    if (cycle > busy_dc_until && cycle > per_dc_until && (busy !== busy_exp || cw.busy !== busy_exp))
      fail($sformatf("busy %b / ctl.busy %b, expected %b", busy, cw.busy, busy_exp));
    if (cw.fail !== fail_exp || fail_out !== fail_exp)
      fail($sformatf("fail %b / ctl.fail %b, expected %b", fail_out, cw.fail, fail_exp));
    if (in_exp && wb.walker_idle) fail("walker_idle high during an experiment");
    if (ms == MS_IDLE && !cw.run_start && !wp.start && !wb.walker_idle)
      fail("walker_idle low while idle");
    if (ms == MS_GAP && swap_req && rep > 0 && wb.active_validated && !cw.run_abort &&
        !wb.walker_idle)
      fail("walker_idle low at an experiment boundary with a swap pending");
    if (in_exp || (ms == MS_GAP && !gap_cancel)) begin
      if (int'(cw.repeats_left) != rep)
        fail($sformatf("repeats_left %0d, expected %0d", cw.repeats_left, rep));
    end else if (ms != MS_GAP && cw.repeats_left != 0)
      fail($sformatf("repeats_left %0d while no repeat is left", cw.repeats_left));
    if (ms == MS_IDLE && cw.state != WS_IDLE) fail($sformatf("ctl.state %0d idle", cw.state));
    if ((ms == MS_XW || ms == MS_YW || ms == MS_CHECK || (ms == MS_FIRST && ev == EV_X)) &&
        cw.state != WS_RUNNING)
      fail($sformatf("ctl.state %0d while running", cw.state));
    if ((ms == MS_VRD || (ms == MS_FIRST && ev == EV_V && !(quiet && ex_status == int'(ST_OK))))
        && cw.state != WS_VERDICT)
      fail($sformatf("ctl.state %0d while holding a verdict", cw.state));
    if ((ms == MS_SUM || (ms == MS_SUMW && vs.valid) || (ms == MS_FIRST && ev == EV_V && quiet &&
                                                           ex_status == int'(ST_OK) && vs.valid))
        && cw.state != WS_SUMMARY)
      fail($sformatf("ctl.state %0d while holding a SUMMARY", cw.state));
    if (x_valid && vs.valid) fail("x_valid and a word valid together");
    if (resp_now && ms != MS_YW) fail("bench: in-time response outside the wait for it");

    // Stray responses and their count.
    if (drv_y_valid) y_total++;
    if (resp_now) y_resp_count++;
    if (stray_now) begin
      if (stray_exp < STRAY_MAX) stray_exp++;
      case (ms)
        MS_IDLE: stray_by_kind[0]++;
        MS_GAP: stray_by_kind[1]++;
        MS_XW: stray_by_kind[(x_ready)?3 : 2]++;
        MS_FIRST: stray_by_kind[(ev==EV_V)?4 : ((x_ready)?3 : 2)]++;
        MS_VRD: stray_by_kind[(ex_status==int'(ST_BANK_ERROR))?7 : 4]++;
        MS_CHECK: stray_by_kind[5]++;
        MS_SUMW, MS_SUM: stray_by_kind[6]++;
        default: fail("bench: stray response injected while the walker waits for one");
      endcase
    end
    quiet_cycles = drv_y_valid ? 0 : quiet_cycles + 1;
    if (quiet_cycles >= 3 && int'(cw.stray_count) != stray_exp)
      fail($sformatf("stray_count %0d, expected %0d", cw.stray_count, stray_exp));

    if (in_exp && ms != MS_VRD && cycle - start_cycle > VERDICT_BOUND)
      fatal_error($sformatf("no verdict %0d cycles after the start", cycle - start_cycle));

    // ABORT cancels the repeats not yet started.
    rep_before_abort = rep;
    if (cw.run_abort && in_exp) rep = 0;

    if (wp.run_idle !== (ms == MS_IDLE) && !(run_end_early_seen && ms == MS_GAP))
      fail($sformatf("run_idle %b, expected %b", wp.run_idle, ms == MS_IDLE));
    case (ms)
      MS_IDLE: begin
        if (x_valid || vs.valid) fail("x_valid or a word valid while idle");
        if (cw.run_start && wp.start) fail("bench: run_start with per.start");
        if (cw.run_abort && wp.active && !cw.run_start && !wp.start) begin
          // ABORT while the periodic check is active and no RUN runs: the all-zero SUMMARY.
          quiet = 1'b1;
          periodic = 1'b1;
          run_total = 1;
          run_completed = 0;
          run_non_ok = 0;
          run_first_status = 0;
          run_first_leaf = 0;
          run_words = 0;
          busy_exp = 1'b1;
          ms = MS_SUMW;
          sum_wait = 0;
        end else if (cw.run_start || wp.start) begin
          rep = int'(cw.run_start ? cw.run_count : wp.count);
          periodic = wp.start || cw.run_periodic;
          quiet = cw.run_start ? (cw.run_quiet || cw.run_periodic) : 1'b1;
          run_total = rep;
          if (cw.run_abort) fail("bench: abort with run_start");
          busy_exp = 1'b1;
          run_first_exp = exp_started;
          run_first_verdict = verdicts;
          run_completed = 0;
          run_non_ok = 0;
          run_first_status = 0;
          run_first_leaf = 0;
          run_words = 0;
          last_taken_cycle = 0;
          // No experiment starts on a bank that is not validated, nor in a cycle with
          // swap_pending high (the RUN is taken; its first experiment starts after the swap).
          if (swap_req || !wb.active_validated) ms = MS_GAP;
          else start_experiment();
        end
      end
      MS_GAP: begin
        if (x_valid) fail("x_valid between experiments");
        if (rep == 0 || cw.run_abort || gap_cancel) begin
          // ABORT in the cycle a repeat could start wins: no repeat starts.
          rep = 0;
          end_run();
          if (ms == MS_SUMW) summary_cycle();
          else if (vs.valid) fail("word valid at the end of a RUN");
        end else begin
          if (vs.valid) fail("word valid between experiments");
          if (!swap_req) start_experiment();
        end
      end
      MS_FIRST: begin
        if (ev == EV_X) begin
          if (!x_valid || vs.valid)
            fail($sformatf("step %0d: x_valid expected in this cycle", step_index));
          else if (int'(x_data) != ex_x[step_index])
            fail($sformatf(
                 "step %0d: x_data %0d, expected %0d", step_index, x_data, ex_x[step_index]));
          wait_count = 1;
          capture_candidates();
          if (ex_be_last && step_index == ex_nx - 1) begin
            // Parity fault in this node: BANK_ERROR at the end of its first cycle.
            if (x_ready != ex_be_taken) fail("bench: first-cycle x_ready against the plan");
            x_open = x_ready;
            ev = EV_V;
            ms = MS_FIRST;
          end else step_x();
        end else verdict_cycle(rep_before_abort);
      end
      MS_XW: begin
        wait_count++;
        if (!x_valid) fail($sformatf("x_valid fell without a transfer at t = %0d", wait_count));
        else if (int'(x_data) != ex_x[step_index]) fail("x_data changed while not taken");
        step_x();
      end
      MS_YW: begin
        wait_count++;
        if (x_valid || vs.valid) fail("x_valid or verdict valid while waiting for the response");
        if (resp_now) begin
          trace_due[cycle+1].step = 1'b1;
          trace_due[cycle+1].node = ex_node[step_index];
          trace_due[cycle+1].x = ex_x[step_index];
          trace_due[cycle+1].y = int'(drv_y_data);
          trace_due[cycle+1].has_y = 1'b1;
          x_open = 1'b0;
          step_index++;
          if (step_index < ex_nx) begin
            ev = EV_X;
            ms = MS_FIRST;
          end else if (ex_check) ms = MS_CHECK;
          else begin
            ev = EV_V;
            ms = MS_FIRST;
          end
        end else if (wait_count == TIMEOUT_CYC) begin
          ev = EV_V;
          ms = MS_FIRST;
        end
      end
      MS_CHECK: begin
        if (x_valid || vs.valid) fail("x_valid or verdict valid in the CHECK cycle");
        ev = EV_V;
        ms = MS_FIRST;
      end
      MS_VRD: begin
        if (!vs.valid || x_valid) fail("verdict valid fell before it was taken");
        else step_verdict();
      end
      MS_SUMW, MS_SUM: summary_cycle();
      default: fail("monitor state");
    endcase

    // An upset copy of the weights or the alphabet ends the experiment at the end of this cycle
    // with BANK_ERROR at the node it is at; a symbol taken in this cycle or before is applied.
    if (copy_end) begin
      bit taken = x_open;
      ex_status = int'(ST_BANK_ERROR);
      ex_leaf = ex_node[step_index];
      ex_steps = step_index + (taken ? 1 : 0);
      ex_sum = ex_sum_before[step_index] + (taken ? ex_wcopy[ex_x[step_index]] : 0);
      ex_word = make_verdict(ST_BANK_ERROR, 8'(ex_leaf), 13'(ex_sum), 6'(ex_steps));
      ex_fast = 1'b0;
      ex_check = 1'b0;
      ex_be_last = 1'b0;
      ex_cand_be = 1'b0;
      // The target has used the plans of the steps presented so far, this one included.
      ref_idx = st_idx + step_index + 1;
      if (x_taken_now) be_plan[st_idx+step_index] = 1'b1;
      else if (taken) begin
        tg_resp_kind = 2;  // the response on its way is stray
        tg_win_hi = cycle;
      end
      ev = EV_V;
      ms = MS_FIRST;
    end

    // A verdict is made at this edge: fail rises with any status but OK, bank_err strobes in
    // this cycle for BANK_ERROR; fail falls only at fail_clr without a non-OK verdict.
    made = (ms == MS_FIRST) && (ev == EV_V);
    if (made) begin
      if (x_open) begin  // the last step's symbol was taken, its response never came
        trace_due[cycle+1].step = 1'b1;
        trace_due[cycle+1].node = ex_node[step_index];
        trace_due[cycle+1].x = ex_x[step_index];
        trace_due[cycle+1].y = 0;
        trace_due[cycle+1].has_y = 1'b0;
        x_open = 1'b0;
      end
      trace_due[cycle+1].fin = 1'b1;
      trace_due[cycle+1].status = ex_status;
      trace_due[cycle+1].leaf = ex_leaf;
      trace_due[cycle+1].sum = ex_sum;
      trace_due[cycle+1].steps = ex_steps;
      trace_due[cycle+1].index = run_exp_index;
    end
    if (ev_if.verdict_fail !== (made && ex_status != int'(ST_OK)))
      fail($sformatf(
           "evt.verdict_fail %b, expected %b", ev_if.verdict_fail, made && ex_status != int'(ST_OK)
           ));
    if (wb.bank_err !== (made && ex_status == int'(ST_BANK_ERROR)))
      fail($sformatf(
           "bank_err %b, expected %b", wb.bank_err, made && ex_status == int'(ST_BANK_ERROR)));
    // bank_err_evt: one strobe per BANK_ERROR verdict, with bank_err or in the cycle after it.
    if (made && ex_status == int'(ST_BANK_ERROR)) begin
      if (evt_pending) fail("no bank_err_evt for a BANK_ERROR verdict");
      evt_pending  = 1'b1;
      evt_deadline = cycle + 1;
      bank_err_count++;
    end
    if (cw.bank_err_evt) begin
      if (evt_pending) evt_pending = 1'b0;
      else fail("bank_err_evt without a BANK_ERROR verdict");
    end else if (evt_pending && cycle >= evt_deadline) begin
      fail("no bank_err_evt for a BANK_ERROR verdict");
      evt_pending = 1'b0;
    end
    if (made && ex_status != int'(ST_OK)) begin
      if (!fail_exp) fail_rise_count++;
      if (cw.fail_clr) begin
        fail_clr_lost_count++;
        if (trace) $display("fail_clr at the edge of status %0d, exp %0d", ex_status, exp_started);
      end
      fail_exp = 1'b1;
    end else if (cw.fail_clr) fail_exp = 1'b0;
    // run_end at the edge a RUN ends, with its failed and cut flags.
    if (run_end_early_seen && run_end_due) begin
      run_end_due = 1'b0;  // it ended one edge earlier
      run_end_early_seen = 1'b0;
    end else if (wp.run_end && !run_end_due && run_end_early_ok) begin
      run_end_due = 1'b1;
      run_end_early_seen = 1'b1;
    end
    run_end_early_ok = 1'b0;
    if (wp.run_end !== run_end_due)
      fail($sformatf("run_end %b, expected %b", wp.run_end, run_end_due));
    else if (run_end_due) begin
      run_end_count++;
      if (wp.run_failed !== (run_non_ok != 0))
        fail($sformatf("run_failed %b, expected %b", wp.run_failed, run_non_ok != 0));
      if (wp.run_cut !== (run_completed < run_total))
        fail($sformatf(
             "run_cut %b, expected %b (%0d of %0d experiments)",
             wp.run_cut,
             run_completed < run_total,
             run_completed,
             run_total
             ));
    end
    run_end_due = 1'b0;
    if (periodic_test) begin
      // busy covers the periodic check; its edges with active are not compared.
      if (ms == MS_IDLE) busy_exp = wp.active;
      if (wp.active != active_seen) begin
        per_dc_until = cycle + 2;
        active_seen  = wp.active;
      end
    end
  endfunction

  // Trace port: every strobe in its cycle with its fields, nothing else.
  function automatic void trace_cycle();
    trace_due_t due;
    if (trace_due.exists(cycle)) begin
      due = trace_due[cycle];
      trace_due.delete(cycle);
    end else due = '{default: 0};
    if ($isunknown({wt.exp_start, wt.step_valid, wt.exp_end})) fail("trace strobe unknown");
    if (wt.exp_start !== due.start)
      fail($sformatf("trace exp_start %b, expected %b", wt.exp_start, due.start));
    if (wt.step_valid !== due.step)
      fail($sformatf("trace step_valid %b, expected %b", wt.step_valid, due.step));
    else if (due.step) begin
      trace_steps_seen++;
      if (int'(wt.step_node) != due.node || int'(wt.step_x) != due.x ||
          int'(wt.step_y) != due.y || wt.step_has_y !== due.has_y)
        fail($sformatf(
             "trace step {node %0d x %0d y %0d has_y %b}, expected {node %0d x %0d y %0d has_y %b}",
             wt.step_node,
             wt.step_x,
             wt.step_y,
             wt.step_has_y,
             due.node,
             due.x,
             due.y,
             due.has_y
             ));
    end
    if (wt.exp_end !== due.fin)
      fail($sformatf("trace exp_end %b, expected %b", wt.exp_end, due.fin));
    else if (due.fin) begin
      trace_ends_seen++;
      if (int'(wt.end_status) != due.status || int'(wt.end_leaf) != due.leaf ||
          int'(wt.end_weight_sum) != due.sum || int'(wt.end_steps) != due.steps ||
          int'(wt.end_index) != due.index)
        fail($sformatf(
             "trace exp_end {status %0d leaf %0d sum %0d steps %0d index %0d}, expected {%0d %0d %0d %0d %0d}",
             wt.end_status,
             wt.end_leaf,
             wt.end_weight_sum,
             wt.end_steps,
             wt.end_index,
             due.status,
             due.leaf,
             due.sum,
             due.steps,
             due.index
             ));
    end
  endfunction

  // The entry cycle of step step_index: what the bank holds now for each candidate, and the
  // candidate ports' addresses.
  function automatic void capture_candidates();
    int bk = st_bank;
    int node = ex_node[step_index];
    cap_step = step_index;
    cap_cycle = cycle;
    cap_node = node;
    cand_dep_mask = 0;
    if (int'(wb.rd_node) != node)
      fail($sformatf("entry cycle: main port node %0d, expected %0d", wb.rd_node, node));
    // A node never written (entered through an upset used bit) has no stored slots to compare.
    if (b_used[bk][node] == 0 && !b_written[bk][node]) begin
      cap_step = -1;
      return;
    end
    for (int r = 0; r < NRESP; r++) begin
      int br = (ex_sync[step_index] != 0) ? 0 : r;
      int value = b_value[bk][node][br];
      cap_kind[r] = b_kind[bk][node][br];
      cap_value[r] = value;
      cap_par[r] = par_of((cap_kind[r] << VAL_W) | value, VAL_W + 2) ^ b_bflip[bk][node][br];
      cap_in_range[r] = (value < NODES && value > node) ? 1 : 0;
      if (cap_kind[r] == int'(KIND_CHILD) && cap_in_range[r] != 0) begin
        if (int'(wb.cand_node[r]) != value)
          fail($sformatf(
               "entry cycle: candidate port %0d names node %0d, expected %0d",
               r,
               wb.cand_node[r],
               value
               ));
        cap_used[r] = b_used[bk][value];
        cap_sync[r] = b_sync[bk][value];
        cap_sym[r] = b_sym[bk][value];
        cap_hpar[r] = par_of((cap_used[r] << (X_W + 1)) | (cap_sync[r] << X_W) | cap_sym[r],
                             X_W + 2) ^ b_hflip[bk][value];
        cap_over[r] = (ex_sum_before[step_index] + ex_wcopy[ex_x[step_index]] +
                       ex_wcopy[cap_sym[r]] > st_budget) ? 1 : 0;
      end
    end
  endfunction

  // Every candidate register against its capture, in every cycle after the entry cycle up to
  // and including the response-accept cycle, unless it was deposited into (a test stimulus).
  function automatic void candidate_cycle();
    if (!(ms == MS_XW || ms == MS_YW) || step_index != cap_step || cycle <= cap_cycle) return;
    for (int r = 0; r < NRESP; r++) begin
      bit child;
      if ((cand_dep_mask >> r) & 1) continue;
      cand_checks++;
      child = cap_kind[r] == int'(KIND_CHILD) && cap_in_range[r] != 0;
      if (int'(dut.cand_kind[r]) != cap_kind[r] || int'(dut.cand_value[r]) != cap_value[r] ||
          int'(dut.cand_br_par[r]) != cap_par[r] || int'(dut.cand_in_range[r]) != cap_in_range[r])
        fail($sformatf(
             "node %0d candidate %0d: {kind %0d value %0d par %0d in_range %0d}, bank held {%0d %0d %0d %0d}",
             cap_node,
             r,
             dut.cand_kind[r],
             dut.cand_value[r],
             dut.cand_br_par[r],
             dut.cand_in_range[r],
             cap_kind[r],
             cap_value[r],
             cap_par[r],
             cap_in_range[r]
             ));
      if (child && (int'(dut.cand_used[r]) != cap_used[r] || int'(dut.cand_sync[r]) != cap_sync[r] ||
                    int'(dut.cand_sym[r]) != cap_sym[r] || int'(dut.cand_hdr_par[r]) != cap_hpar[r] ||
                    int'(dut.cand_over[r]) != cap_over[r]))
        fail($sformatf(
             "node %0d candidate %0d: header {used %0d sync %0d x %0d par %0d over %0d}, expected {%0d %0d %0d %0d %0d}",
             cap_node,
             r,
             dut.cand_used[r],
             dut.cand_sync[r],
             dut.cand_sym[r],
             dut.cand_hdr_par[r],
             dut.cand_over[r],
             cap_used[r],
             cap_sync[r],
             cap_sym[r],
             cap_hpar[r],
             cap_over[r]
             ));
    end
  endfunction

  // The target: takes x when its plan says so, answers from its table, injects strays.
  function automatic void target_cycle();
    int next_cycle_no;
    plan_t next_plan;
    next_cycle_no = cycle + 1;
    if (x_valid) begin
      if (!tg_active) begin
        tg_active = 1'b1;
        tg_xwait  = 0;
        tg_plan   = get_plan(tgt_idx);
      end
      if (x_ready != (tg_xwait >= tg_plan.sx)) fail("bench: x_ready out of step with the plan");
      if (x_ready) begin
        int resp;
        int t_take;
        bit be_step;
        t_take = tg_xwait + 1;
        be_step = be_plan.exists(tgt_idx);
        resp = (tg_plan.yforce >= 0) ? tg_plan.yforce : m_out[tgt_state][x_data];
        tgt_state = m_next[tgt_state][x_data];
        tg_win_lo = cycle + 1;
        if (!tg_plan.mute) begin
          tg_resp_cycle = cycle + tg_plan.lat;
          tg_resp_y = resp;
          tg_resp_kind = (t_take + tg_plan.lat <= TIMEOUT_CYC && !be_step) ? 1 : 2;
        end
        tg_win_hi = (t_take + tg_plan.lat <= TIMEOUT_CYC && !tg_plan.mute) ?
            cycle + tg_plan.lat : cycle + (TIMEOUT_CYC - t_take);
        if (be_step) tg_win_hi = tg_win_lo - 1;  // the walker waits for nothing
        tg_active = 1'b0;
        tgt_idx++;
      end else begin
        tg_xwait++;
        if (tg_plan.stray_at_take && tg_xwait == tg_plan.sx) begin
          tg_stray_cycle = next_cycle_no;
          tg_stray_y = tg_plan.stray_y;
        end
      end
    end else if (tg_active) begin
      tg_active = 1'b0;  // withdrawn at the timeout or at a parity error
      tgt_idx++;
    end

    // The response wire of the next cycle.
    if (tg_resp_cycle == next_cycle_no) begin
      drv_y_valid <= 1'b1;
      drv_y_data  <= Y_W'(tg_resp_y);
      drv_y_kind  <= tg_resp_kind;
    end else if (tg_stray_cycle == next_cycle_no) begin
      drv_y_valid <= 1'b1;
      drv_y_data  <= Y_W'(tg_stray_y);
      drv_y_kind  <= 3;
    end else if (!(next_cycle_no >= tg_win_lo && next_cycle_no <= tg_win_hi) && $urandom_range(
            0, 99
        ) < p_stray) begin
      drv_y_valid <= 1'b1;
      drv_y_data  <= Y_W'($urandom);
      drv_y_kind  <= 3;
    end else begin
      drv_y_valid <= 1'b0;
      drv_y_data  <= Y_W'($urandom);
      drv_y_kind  <= 0;
    end
    drv_xwait <= tg_active ? tg_xwait : 0;
    next_plan = get_plan(tgt_idx);
    drv_sx <= tg_active ? tg_plan.sx : next_plan.sx;
    drv_idle_ready <= ($urandom_range(0, 99) < p_idle_ready);
  endfunction

  function automatic void target_reset();
    tg_active = 1'b0;
    tg_xwait = 0;
    tg_win_lo = 1;
    tg_win_hi = 0;
    tg_resp_cycle = -1;
    tg_stray_cycle = -1;
    drv_y_valid <= 1'b0;
    drv_y_data <= '0;
    drv_y_kind <= 0;
    drv_xwait <= 0;
    drv_sx <= 0;
    drv_idle_ready <= 1'b0;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      ms = MS_IDLE;
      rep = 0;
      quiet = 1'b0;
      busy_exp = 1'b0;
      stray_exp = 0;
      quiet_cycles = 0;
      fail_exp = 1'b0;
      evt_pending = 1'b0;
      ref_idx = ref_idx + 1000;
      tgt_idx = ref_idx;
      trace_due.delete();
      run_end_due = 1'b0;
      run_end_early_ok = 1'b0;
      run_end_early_seen = 1'b0;
      x_open = 1'b0;
      copy_end_req = 1'b0;
      periodic = 1'b0;
      cap_step = -1;
      target_reset();
      active_q <= 1'b0;
      swap_req <= 1'b0;
      b_valid[0] = 1'b0;
      b_valid[1] = 1'b0;
      reset_count++;
    end else begin
      monitor_cycle();
      target_cycle();
      if (wb.bank_err) b_valid[wb.rd_bank] = 1'b0;
      if (swap_req && wb.walker_idle) begin
        active_q <= ~active_q;
        swap_req <= 1'b0;
        swap_count++;
        swap_cycle = cycle;
      end
    end
    case (vready_mode)
      1: vs.ready <= 1'b0;
      2: vs.ready <= 1'b1;
      default: vs.ready <= ($urandom_range(0, 99) < p_vready);
    endcase
    noise_kind  <= (2 * NRESP)'($urandom);
    noise_value <= (VAL_W * NRESP)'($urandom);
    noise_par   <= NRESP'($urandom);
  end

  // ================================================================ trees, upsets and machines
  // An unused node's header is all-zero with good parity (reset, CLEAR).
  function automatic void unuse(input int bk, input int index);
    b_used[bk][index] = 0;
    b_sym[bk][index] = 0;
    b_sync[bk][index] = 0;
    b_hflip[bk][index] = 1'b0;
    b_written[bk][index] = 1'b0;
  endfunction

  function automatic void tree_clear(input int bk);
    for (int n = 0; n < NODES; n++) begin
      unuse(bk, n);
      for (int r = 0; r < NRESP; r++) begin
        b_kind[bk][n][r]  = int'(KIND_NONE);
        b_value[bk][n][r] = 0;
        b_bflip[bk][n][r] = 1'b0;
      end
    end
    for (int s = 0; s < NSYM; s++) begin
      b_weight[bk][s] = 0;
      b_wflip[bk][s]  = 1'b0;
    end
    b_yalpha[bk] = 0;
    b_aflip[bk]  = 1'b0;
  endfunction

  // WR_NODE: used, symbol and sync; every slot NONE, value 0.
  function automatic void node(input int bk, input int index, input int sym, input int sync = 0);
    b_used[bk][index] = 1;
    b_sym[bk][index] = sym;
    b_sync[bk][index] = sync;
    b_hflip[bk][index] = 1'b0;
    b_written[bk][index] = 1'b1;
    for (int r = 0; r < NRESP; r++) begin
      b_kind[bk][index][r]  = int'(KIND_NONE);
      b_value[bk][index][r] = 0;
      b_bflip[bk][index][r] = 1'b0;
    end
  endfunction

  // WR_BRANCH: a NONE branch stores value 0.
  function automatic void branch(input int bk, input int index, input int resp,
                                 input logic [1:0] kind, input int value);
    b_kind[bk][index][resp]  = int'(kind);
    b_value[bk][index][resp] = (kind == KIND_NONE) ? 0 : value;
    b_bflip[bk][index][resp] = 1'b0;
  endfunction

  // Single-bit upsets. which: a data bit of the item, or -1 for its parity bit. Each upset is
  // remembered so that undo_upsets() can flip the same bits back.
  typedef enum int {
    UP_HEADER,  // which: 0 used, 1 sync, 2.. symbol bits
    UP_SLOT,    // which: 0..VAL_W-1 value bits, VAL_W.. kind bits
    UP_WEIGHT,
    UP_YALPHA
  } upset_kind_t;

  typedef struct {
    upset_kind_t kind;
    int bk;
    int index;
    int resp;
    int which;
  } upset_t;

  upset_t upsets_done[$];
  int upset_count;

  function automatic void apply_upset(input upset_t up);
    case (up.kind)
      UP_HEADER: begin
        case (up.which)
          -1: ;
          0: b_used[up.bk][up.index] ^= 1;
          1: b_sync[up.bk][up.index] ^= 1;
          default: b_sym[up.bk][up.index] ^= 1 << (up.which - 2);
        endcase
        b_hflip[up.bk][up.index] ^= 1'b1;
      end
      UP_SLOT: begin
        if (up.which >= VAL_W) b_kind[up.bk][up.index][up.resp] ^= 1 << (up.which - VAL_W);
        else if (up.which >= 0) b_value[up.bk][up.index][up.resp] ^= 1 << up.which;
        b_bflip[up.bk][up.index][up.resp] ^= 1'b1;
      end
      UP_WEIGHT: begin
        if (up.which >= 0) b_weight[up.bk][up.index] ^= 1 << up.which;
        b_wflip[up.bk][up.index] ^= 1'b1;
      end
      default: begin
        if (up.which >= 0) b_yalpha[up.bk] ^= 1 << up.which;
        b_aflip[up.bk] ^= 1'b1;
      end
    endcase
  endfunction

  function automatic void upset(input upset_kind_t kind, input int bk, input int index,
                                input int resp, input int which);
    upset_t up;
    up = '{kind: kind, bk: bk, index: index, resp: resp, which: which};
    apply_upset(up);
    upsets_done.push_back(up);
    upset_count++;
  endfunction

  // Upsets that landed during the current experiment, each after the entry cycle of the node
  // at step position pos; shown: the model's bits hold it now.
  typedef struct {
    upset_t up;
    int pos;
    bit shown;
  } mid_upset_t;

  mid_upset_t mid_upsets[$];

  // The bank as read in the entry cycle of the node at step position readpos (0: the start and
  // the root's entry): an upset that landed at position pos is in it only if pos < readpos.
  function automatic void set_view(input int readpos);
    foreach (mid_upsets[i]) begin
      bit want = mid_upsets[i].pos < readpos;
      if (want != mid_upsets[i].shown) begin
        apply_upset(mid_upsets[i].up);
        mid_upsets[i].shown = want;
      end
    end
  endfunction

  // Flips every upset bit back and validates both banks again (the host rewrote them).
  function automatic void undo_upsets();
    while (upsets_done.size() > 0) apply_upset(upsets_done.pop_back());
    b_valid[0] = 1'b1;
    b_valid[1] = 1'b1;
  endfunction

  // One random upset in bank bk, anywhere.
  function automatic void random_upset(input int bk);
    case (pick(
        3
    ))
      0: upset(UP_HEADER, bk, $urandom_range(0, NODES - 1), 0, $urandom_range(-1, X_W + 1));
      1: begin
        int victim = $urandom_range(0, NODES - 1);
        for (int tries = 0; tries < 64 && b_used[bk][victim] == 0; tries++)
        victim = $urandom_range(0, NODES - 1);
        // Value and parity bits only: a kind bit could leave kind 3, which no write stores.
        upset(UP_SLOT, bk, victim, $urandom_range(0, NRESP - 1), $urandom_range(-1, VAL_W - 1));
      end
      2: upset(UP_WEIGHT, bk, $urandom_range(0, NSYM - 1), 0, $urandom_range(-1, W_W - 1));
      default: upset(UP_YALPHA, bk, 0, 0, $urandom_range(-1, NRESP - 1));
    endcase
  endfunction

  // Upsets applied at the edge before a given experiment of the run starts (hook_exp counts
  // experiments since time 0), so its entry and first cycle both see them.
  int hook_exp;
  upset_t hook_upsets[$];

  function automatic void boundary_hook();
    if (hook_exp == exp_started + 1) begin
      foreach (hook_upsets[i]) begin
        apply_upset(hook_upsets[i]);
        upsets_done.push_back(hook_upsets[i]);
        upset_count++;
      end
      hook_upsets.delete();
      hook_exp = -1;
    end
  endfunction

  // Tree D1: weights x0=1 x1=2 x2=3 (x3 unused), responses {0,1,2} legal.
  //   node 0 (x1): y0 -> node 3, y1 -> leaf 5, y2 -> NONE, y3 -> node 4 (y3 is illegal)
  //   node 3 (x0, sync): branch 0 -> node 7; branches 1..3 lead elsewhere and must be ignored
  //   node 7 (x2): y0 -> leaf 17, y1 -> NONE, y2 -> node 20
  //   node 20 (x2, sync): branch 0 -> leaf 31
  function automatic void tree_d1(input int bk);
    tree_clear(bk);
    b_weight[bk][0] = 1;
    b_weight[bk][1] = 2;
    b_weight[bk][2] = 3;
    b_yalpha[bk] = 4'b0111;
    node(bk, 0, 1);
    branch(bk, 0, 0, KIND_CHILD, 3);
    branch(bk, 0, 1, KIND_LEAF, 5);
    branch(bk, 0, 3, KIND_CHILD, 4);
    node(bk, 4, 0);
    branch(bk, 4, 0, KIND_LEAF, 6);
    node(bk, 3, 0, 1);
    branch(bk, 3, 0, KIND_CHILD, 7);
    branch(bk, 3, 1, KIND_LEAF, 9);
    branch(bk, 3, 2, KIND_NONE, 0);
    branch(bk, 3, 3, KIND_CHILD, 4);
    node(bk, 7, 2);
    branch(bk, 7, 0, KIND_LEAF, 17);
    branch(bk, 7, 2, KIND_CHILD, 20);
    node(bk, 20, 2, 1);
    branch(bk, 20, 0, KIND_LEAF, 31);
    branch(bk, 20, 1, KIND_NONE, 0);
    branch(bk, 20, 2, KIND_LEAF, 1);
  endfunction

  // Tree D2, for the other bank: node 0 (x0, weight 4): y0 -> leaf 11, y1 -> leaf 12,
  // y2 -> node 1, y3 -> leaf 13; node 1 (x3, weight 7): every response -> leaf 14.
  function automatic void tree_d2(input int bk);
    tree_clear(bk);
    b_weight[bk][0] = 4;
    b_weight[bk][1] = 1;
    b_weight[bk][2] = 2;
    b_weight[bk][3] = 7;
    b_yalpha[bk] = 4'b1111;
    node(bk, 0, 0);
    branch(bk, 0, 0, KIND_LEAF, 11);
    branch(bk, 0, 1, KIND_LEAF, 12);
    branch(bk, 0, 2, KIND_CHILD, 1);
    branch(bk, 0, 3, KIND_LEAF, 13);
    node(bk, 1, 3);
    for (int r = 0; r < NRESP; r++) branch(bk, 1, r, KIND_LEAF, 14);
  endfunction

  // Tree C1, for the CHECK path: weights x0=1 x1=2 x2=3 x3=4, every response legal.
  //   node 0 (x1): y0 -> node 5 (unused), y1 -> node 6, y2 -> leaf 7, y3 -> node 2
  //   node 6 (x3): every response -> leaf 8
  //   node 2 (x0, sync): branch 0 -> node 9 (unused)
  function automatic void tree_c1(input int bk);
    tree_clear(bk);
    for (int s = 0; s < NSYM; s++) b_weight[bk][s] = s + 1;
    b_yalpha[bk] = 4'b1111;
    node(bk, 0, 1);
    branch(bk, 0, 0, KIND_CHILD, 5);
    branch(bk, 0, 1, KIND_CHILD, 6);
    branch(bk, 0, 2, KIND_LEAF, 7);
    branch(bk, 0, 3, KIND_CHILD, 2);
    node(bk, 6, 3);
    for (int r = 0; r < NRESP; r++) branch(bk, 6, r, KIND_LEAF, 8);
    node(bk, 2, 0, 1);
    branch(bk, 2, 0, KIND_CHILD, 9);
  endfunction

  // A chain of len nodes, every response moving to the next node, all weights w: an
  // experiment of exactly len symbols weighing len * w.
  function automatic void tree_chain(input int bk, input int len, input int weight);
    tree_clear(bk);
    for (int s = 0; s < NSYM; s++) b_weight[bk][s] = weight;
    b_yalpha[bk] = 2 ** NRESP - 1;
    for (int n = 0; n < len; n++) begin
      node(bk, n, n % NSYM, (n % 4 == 3) ? 1 : 0);
      for (int r = 0; r < NRESP; r++)
      if (n < len - 1) branch(bk, n, r, KIND_CHILD, n + 1);
      else branch(bk, n, r, KIND_LEAF, len % 32);
    end
  endfunction

  // A random tree that VALIDATE would pass: children above their parents, used symbols with
  // non-zero weight; some responses outside the output alphabet.
  function automatic void tree_random(input int bk);
    int syms[$];
    bit used[NODES];
    tree_clear(bk);
    for (int s = 0; s < NSYM; s++)
    if ($urandom_range(0, 3) != 0) begin
      b_weight[bk][s] = $urandom_range(1, WMAX);
      syms.push_back(s);
    end
    if (syms.size() == 0) begin
      b_weight[bk][NSYM>2?2 : NSYM-1] = $urandom_range(1, WMAX);
      syms.push_back(NSYM > 2 ? 2 : NSYM - 1);
    end
    b_yalpha[bk] = ($urandom_range(0, 2) == 0) ? $urandom_range(1, 2 ** NRESP - 1) : 2 ** NRESP - 1;
    used[0] = 1'b1;
    for (int n = 0; n < NODES; n++) begin
      if (!used[n]) continue;
      node(bk, n, syms[$urandom_range(0, syms.size()-1)], ($urandom_range(0, 4) == 0));
      for (int r = 0; r < NRESP; r++) begin
        int choice = $urandom_range(0, 9);
        if (choice < 6 && n < NODES - 1) begin
          int child = $urandom_range(n + 1, (n + 4 < NODES - 1) ? n + 4 : NODES - 1);
          used[child] = 1'b1;
          branch(bk, n, r, KIND_CHILD, child);
        end else if (choice < 9) branch(bk, n, r, KIND_LEAF, $urandom_range(0, 2 ** LABEL_W - 1));
        else branch(bk, n, r, KIND_NONE, 0);
      end
    end
  endfunction

  // Tree B1, with the faults VALIDATE rejects (BAD_CHILD) on a tree whose nodes are used and
  // whose symbols are legal. Weights x0=1 x1=2 x2=3 x3=4, every response legal.
  //   node 0 (x1): y0 -> node 5, y1 -> node 9 (unused), y2 -> node 0 (self arc), y3 -> node 12
  //   node 2 (x3), node 3 (x0): used, every response -> leaf 2 / leaf 3 (only back arcs lead here)
  //   node 5 (x0): y0 -> node 2 (back arc), y1 -> node 5 (self arc), y2 -> node 7,
  //                y3 -> node 30 (unused)
  //   node 7 (x2): y0 -> leaf 17, y1 -> node 25, y2 -> node 0 (back arc), y3 -> node 20
  //   node 12 (x2, sync): branch 0 -> node 3 (back arc); branches 1..3 -> node 20, leaf 9, NONE
  //   node 20 (x1, sync): branch 0 -> node 20 (self arc); branches 1..3 -> leaf 21, node 25, NONE
  //   node 25 (x3, sync): branch 0 -> node 27 (unused); branches 1..3 -> leaf 26, node 31, node 31
  //   node 31 (x0): every response -> leaf 31
  // A CHILD value at or above NODES cannot be written here: with NODES = 32 the branch value
  // has VAL_W = 5 bits, so every value names a node index below NODES.
  function automatic void tree_bad(input int bk);
    tree_clear(bk);
    for (int s = 0; s < NSYM; s++) b_weight[bk][s] = s + 1;
    b_yalpha[bk] = 2 ** NRESP - 1;
    node(bk, 0, 1);
    branch(bk, 0, 0, KIND_CHILD, 5);
    branch(bk, 0, 1, KIND_CHILD, 9);
    branch(bk, 0, 2, KIND_CHILD, 0);
    branch(bk, 0, 3, KIND_CHILD, 12);
    node(bk, 2, 3);
    node(bk, 3, 0);
    for (int r = 0; r < NRESP; r++) begin
      branch(bk, 2, r, KIND_LEAF, 2);
      branch(bk, 3, r, KIND_LEAF, 3);
    end
    node(bk, 5, 0);
    branch(bk, 5, 0, KIND_CHILD, 2);
    branch(bk, 5, 1, KIND_CHILD, 5);
    branch(bk, 5, 2, KIND_CHILD, 7);
    branch(bk, 5, 3, KIND_CHILD, 30);
    node(bk, 7, 2);
    branch(bk, 7, 0, KIND_LEAF, 17);
    branch(bk, 7, 1, KIND_CHILD, 25);
    branch(bk, 7, 2, KIND_CHILD, 0);
    branch(bk, 7, 3, KIND_CHILD, 20);
    node(bk, 12, 2, 1);
    branch(bk, 12, 0, KIND_CHILD, 3);
    branch(bk, 12, 1, KIND_CHILD, 20);
    branch(bk, 12, 2, KIND_LEAF, 9);
    node(bk, 20, 1, 1);
    branch(bk, 20, 0, KIND_CHILD, 20);
    branch(bk, 20, 1, KIND_LEAF, 21);
    branch(bk, 20, 2, KIND_CHILD, 25);
    node(bk, 25, 3, 1);
    branch(bk, 25, 0, KIND_CHILD, 27);
    branch(bk, 25, 1, KIND_LEAF, 26);
    branch(bk, 25, 2, KIND_CHILD, 31);
    branch(bk, 25, 3, KIND_CHILD, 31);
    node(bk, 31, 0);
    for (int r = 0; r < NRESP; r++) branch(bk, 31, r, KIND_LEAF, 31);
  endfunction

  // A random tree as tree_random, then some CHILD branches turned into self arcs, back arcs
  // and arcs to unused nodes, and now and then the root marked unused.
  function automatic void tree_random_bad(input int bk);
    tree_random(bk);
    for (int n = 0; n < NODES; n++) begin
      if (b_used[bk][n] == 0) continue;
      for (int r = 0; r < NRESP; r++) begin
        int target;
        if ($urandom_range(0, 99) >= 15) continue;
        case (pick(
            2
        ))
          0: target = n;
          1: target = $urandom_range(0, n);
          default: begin
            target = $urandom_range(0, NODES - 1);
            for (int tries = 0; tries < NODES && b_used[bk][target] != 0; tries++)
            target = (target + 1) % NODES;
          end
        endcase
        branch(bk, n, r, KIND_CHILD, target);
      end
    end
    if ($urandom_range(0, 9) == 0) unuse(bk, 0);
  endfunction

  function automatic void machine_random();
    for (int s = 0; s < MSTATES; s++)
    for (int x = 0; x < NSYM; x++) begin
      m_next[s][x] = $urandom_range(0, MSTATES - 1);
      m_out[s][x]  = $urandom_range(0, NRESP - 1);
    end
  endfunction

  // ================================================================ drivers (falling edge)
  task automatic tick(input int cycles = 1);
    cr.wait_cycles(cycles);
  endtask

  // Waits until the RUN is over, no swap is pending and no response is still on its way.
  task automatic wait_idle(input int limit = 400000);
    int waited = 0;
    while (ms != MS_IDLE || busy_exp || swap_req || tg_resp_cycle >= cycle || tg_active) begin
      tick();
      waited++;
      if (waited > limit) fatal_error($sformatf("RUN did not end in %0d cycles", limit));
    end
  endtask

  // Sends run_start for one cycle at the next idle point.
  task automatic start_run(input int count, input bit quiet_run = 1'b0);
    wait_idle();
    cw.run_start = 1'b1;
    // cmd_rx refuses a count above the RUN_W range (RANGE), so none reaches the walker.
    cw.run_count = RUN_W'((count > 2 ** RUN_W - 1) ? 2 ** RUN_W - 1 : count);
    cw.run_quiet = quiet_run;
    tick();
    cw.run_start = 1'b0;
    cw.run_count = RUN_W'($urandom);
    cw.run_quiet = 1'($urandom);
  endtask

  // One RUN to its end; checks the number of verdicts (experiments, shown or not).
  task automatic run(input int count, input int expected_verdicts = -1, input bit quiet_run = 1'b0);
    int verdicts_at_start = verdicts;
    start_run(count, quiet_run);
    wait_idle();
    if (expected_verdicts < 0) expected_verdicts = count;
    if (verdicts - verdicts_at_start != expected_verdicts)
      fail($sformatf(
           "RUN %0d gave %0d verdicts, expected %0d",
           count,
           verdicts - verdicts_at_start,
           expected_verdicts
           ));
  endtask

  // Plans for the next steps, from the next plan index on.
  task automatic plan_at(input int offset, input int sx = 0, input int lat = 1,
                         input int yforce = -1, input bit mute = 0, input bit stray_take = 0,
                         input int stray_y = 0);
    plan_t plan;
    plan = default_plan();
    plan.sx = sx;
    plan.lat = lat;
    plan.yforce = yforce;
    plan.mute = mute;
    plan.stray_at_take = stray_take;
    plan.stray_y = stray_y;
    plans[ref_idx+offset] = plan;
  endtask

  task automatic responses(input int ys[$]);
    foreach (ys[i]) begin
      if (dir_jitter)
        plan_at(i, .sx($urandom_range(0, 3)), .lat($urandom_range(1, 4)), .yforce(ys[i]));
      else plan_at(i, .yforce(ys[i]));
    end
  endtask

  // RUN 1 and compare the verdict with a word written by hand from the specification (this
  // also checks the bench's reference walker).
  task automatic expect_one(input logic [2:0] status, input int leaf, input int sum,
                            input int steps);
    logic [31:0] want;
    want = make_verdict(status, 8'(leaf), 13'(sum), 6'(steps));
    run(1);
    if (held_verdict !== want)
      fail($sformatf("directed: verdict %s, hand-computed %s", vstr(held_verdict), vstr(want)));
    void'(check(1'b1, "directed verdict"));
  endtask

  // A quiet RUN and its SUMMARY against one written by hand.
  task automatic expect_summary(input int count, input int completed, input int non_ok,
                                input logic [2:0] fstat, input int fleaf);
    logic [31:0] want;
    int summaries_before = summaries;
    want = make_summary(8'(completed), 8'(non_ok), fstat, 8'(fleaf));
    run(count, completed, 1'b1);
    if (summaries != summaries_before + 1) fail("quiet RUN: no SUMMARY");
    else if (held_summary !== want)
      fail($sformatf("directed: SUMMARY %s, hand-computed %s", vstr(held_summary), vstr(want)));
    void'(check(1'b1, "directed SUMMARY"));
  endtask

  task automatic request_swap(input int delay = 0);
    fork
      begin
        int count_at_request;
        tick(delay);
        // Never in the cycle of a run_start: cmd_rx cannot send both (SWAP stalls commands).
        #1;
        while (cw.run_start) begin
          tick();
          #1;
        end
        count_at_request = swap_count;
        swap_req = 1'b1;
        while (swap_count == count_at_request) tick();
        swap_req = 1'b0;
      end
    join_none
  endtask

  // Reset; afterwards the host validates both banks again.
  task automatic do_reset(input int cycles);
    cr.rst_n = 1'b0;
    cw.run_start = 1'b0;
    cw.run_abort = 1'b0;
    cw.fail_clr = 1'b0;
    swap_req = 1'b0;
    tick(cycles);
    cr.rst_n   = 1'b1;
    b_valid[0] = 1'b1;
    b_valid[1] = 1'b1;
  endtask

  task automatic pulse_abort();
    cw.run_abort = 1'b1;
    tick();
    cw.run_abort = 1'b0;
  endtask

  task automatic pulse_fail_clr();
    cw.fail_clr = 1'b1;
    tick();
    cw.fail_clr = 1'b0;
  endtask

  task automatic peers_ready();
    plan_random = 1'b0;
    vready_mode = 2;
    p_stray = 0;
  endtask

  task automatic peers_random(input int stall_pct = 30, input int max_stall = 4,
                              input int max_lat = 5, input int timeout_pm = 0, input int stray = 10,
                              input int vready = 60);
    plan_random = 1'b1;
    pr_stall_pct = stall_pct;
    pr_max_stall = max_stall;
    pr_max_lat = max_lat;
    pr_timeout_permille = timeout_pm;
    pr_boundary_permille = timeout_pm / 2;
    pr_illegal_pct = 5;
    pr_stray_take_pct = 20;
    p_stray = stray;
    p_vready = vready;
    vready_mode = 0;
  endtask

  function automatic int exp_started_in_run();
    return exp_started - run_first_exp;
  endfunction

  function automatic int verdicts_in_run();
    return verdicts - run_first_verdict;
  endfunction

  // An upset of a bank entry while an experiment runs, landing after the entry cycle of the node
  // the experiment is at (step position step_index). The walker read the weights, the alphabet,
  // this node's slots and its successors' headers before it: the experiment goes on with those
  // copies, and only the reads of later entry cycles see the upset (doc/spec.rst, "walker",
  // successor prefetch). Predicting the experiment again from its start gives its verdict.
  task automatic upset_midrun(input upset_kind_t kind, input int bk, input int index,
                              input int resp, input int which);
    upset_t up;
    up = '{kind: kind, bk: bk, index: index, resp: resp, which: which};
    apply_upset(up);
    upsets_done.push_back(up);
    upset_count++;
    mid_upsets.push_back('{up: up, pos: step_index, shown: 1'b1});
    ref_idx = ref_predict(st_bank, st_budget, st_mstate, st_idx);
  endtask

  // Deposits into the walker's own registers (single-bit upsets, a test stimulus). Call at a
  // falling edge; the register holds the flipped bit from then on.
  typedef enum int {
    DC_KIND,    // candidate slot fields: a fault the accept cycle finds when it is selected
    DC_VALUE,
    DC_BR_PAR,
    DC_USED,    // candidate header fields: found when the child is entered or in its CHECK
    DC_SYNC,
    DC_HDR_PAR
  } cand_field_t;

  int deposit_count;

  task automatic deposit_cand(input int resp, input cand_field_t field, input int bit_index = 0);
    case (field)
      DC_KIND:   dut.cand_kind[resp][bit_index] = ~dut.cand_kind[resp][bit_index];
      DC_VALUE:  dut.cand_value[resp][bit_index] = ~dut.cand_value[resp][bit_index];
      DC_BR_PAR: dut.cand_br_par[resp] = ~dut.cand_br_par[resp];
      DC_USED:   dut.cand_used[resp] = ~dut.cand_used[resp];
      DC_SYNC:   dut.cand_sync[resp] = ~dut.cand_sync[resp];
      default:   dut.cand_hdr_par[resp] = ~dut.cand_hdr_par[resp];
    endcase
    dut.u_walker_chk.cand_upset_count++;  // tells the checker this change is no load
    deposit_count++;
    cand_dep_mask |= 1 << resp;
    if (field inside {DC_KIND, DC_VALUE, DC_BR_PAR}) begin
      if (!dep_slot.exists(step_index)) dep_slot[step_index] = 0;
      dep_slot[step_index] |= 1 << resp;
    end else begin
      if (!dep_hdr.exists(step_index)) dep_hdr[step_index] = 0;
      dep_hdr[step_index] |= 1 << resp;
      if (field == DC_USED) begin
        if (!dep_used.exists(step_index)) dep_used[step_index] = 0;
        dep_used[step_index] |= 1 << resp;
      end
    end
    ref_idx = ref_predict(st_bank, st_budget, st_mstate, st_idx);
  endtask

  // sym >= 0: a bit of that symbol's weight copy (bit_index < 0: its parity bit); sym < 0: the
  // alphabet copy (bit_index < 0: its parity bit). The experiment ends at the end of this cycle.
  task automatic deposit_copy(input int sym, input int bit_index);
    if (sym >= 0) begin
      if (bit_index < 0) dut.wcopy_par[sym] = ~dut.wcopy_par[sym];
      else dut.wcopy[sym][bit_index] = ~dut.wcopy[sym][bit_index];
    end else begin
      if (bit_index < 0) dut.ycopy_par = ~dut.ycopy_par;
      else dut.ycopy[bit_index] = ~dut.ycopy[bit_index];
    end
    dut.u_walker_chk.copy_upset_count++;
    deposit_count++;
    copy_end_req = 1'b1;
  endtask

  // ================================================================ tests
  // Directed outcomes on tree D1 (bank 0) as a table: responses, budget, and the verdict written
  // by hand from the specification.
  typedef struct {
    int budget;
    int ny;
    int ys[4];
    logic [2:0] status;
    int leaf;
    int sum;
    int steps;
  } outcome_t;

  outcome_t outcome_table[$] = '{
      '{40, 1, '{1, 0, 0, 0}, ST_OK, 5, 2, 1},
      '{40, 1, '{2, 0, 0, 0}, ST_NO_MATCH, 0, 2, 1},
      '{40, 1, '{3, 0, 0, 0}, ST_ILLEGAL_Y, 0, 2, 1},
      '{40, 3, '{0, 2, 0, 0}, ST_OK, 17, 6, 3},
      '{40, 2, '{0, 3, 0, 0}, ST_ILLEGAL_Y, 3, 3, 2},  // illegal at a sync node
      '{40, 4, '{0, 1, 2, 1}, ST_OK, 31, 9, 4},  // sync node 20: branch 0 whatever the response
      '{40, 3, '{0, 0, 1, 0}, ST_NO_MATCH, 7, 6, 3},
      // BUDGET at the root (one CHECK cycle), mid-path, and a path weight equal to the budget.
      '{
          1,
          0,
          '{0, 0, 0, 0},
          ST_BUDGET,
          0,
          0,
          0
      },
      '{0, 0, '{0, 0, 0, 0}, ST_BUDGET, 0, 0, 0},
      '{5, 2, '{0, 0, 0, 0}, ST_BUDGET, 7, 3, 2},
      '{6, 3, '{0, 0, 0, 0}, ST_OK, 17, 6, 3},
      '{9, 4, '{0, 1, 2, 2}, ST_OK, 31, 9, 4},
      '{8, 3, '{0, 1, 2, 0}, ST_BUDGET, 20, 6, 3},
      '{2, 1, '{1, 0, 0, 0}, ST_OK, 5, 2, 1}
  };

  task automatic run_table(input outcome_t table_rows[$]);
    foreach (table_rows[i]) begin
      int ys[$];
      cw.budget = SUM_W'(table_rows[i].budget);
      for (int k = 0; k < table_rows[i].ny; k++) ys.push_back(table_rows[i].ys[k]);
      responses(ys);
      expect_one(table_rows[i].status, table_rows[i].leaf, table_rows[i].sum, table_rows[i].steps);
    end
  endtask

  task automatic t_outcomes();
    tree_d1(0);
    tree_d2(1);
    for (int pass = 0; pass < 2; pass++) begin
      if (pass == 0) peers_ready();
      else begin
        // Same stimulus with x stalls, slow responses, strays and a slow sink.
        peers_ready();
        vready_mode = 0;
        p_vready = 30;
        p_stray = 20;
        dir_jitter = 1'b1;
      end
      run_table(outcome_table);
      // TIMEOUT waiting for x_ready (symbol not applied) and for y_valid (applied).
      cw.budget = SUM_W'(BUDGET_MAX);
      plan_at(0, .sx(TIMEOUT_CYC + 2));
      expect_one(ST_TIMEOUT, 0, 0, 0);
      plan_at(0, .mute(1));
      expect_one(ST_TIMEOUT, 0, 2, 1);
      plan_at(0, .yforce(0));
      plan_at(1, .yforce(1));
      plan_at(2, .sx(TIMEOUT_CYC + 10));
      expect_one(ST_TIMEOUT, 7, 3, 2);
      plan_at(0, .yforce(0));
      plan_at(1, .mute(1));
      expect_one(ST_TIMEOUT, 3, 3, 2);
      // The other bank's tree after a swap.
      request_swap();
      tick(3);
      responses('{1});
      expect_one(ST_OK, 12, 4, 1);
      responses('{2, 0});
      expect_one(ST_OK, 14, 11, 2);
      request_swap();
      tick(3);
    end
    dir_jitter = 1'b0;
  endtask

  // CHILD values up to the top of the VAL_W-bit field: one at or above NODES (storable only where
  // 2^VAL_W > NODES) ends the experiment with NO_MATCH at the current node at once; an unused
  // child below NODES does so after its CHECK cycle.
  task automatic t_child_range();
    int values[$];
    values = '{NODES - 1, 2 ** VAL_W - 1};
    if (2 ** VAL_W > NODES) values.push_back(NODES);
    else
      $display("child_range: 2^VAL_W = %0d, no CHILD value reaches NODES = %0d", 2 ** VAL_W, NODES);
    peers_ready();
    cw.budget = SUM_W'(BUDGET_MAX);
    foreach (values[i]) begin
      tree_clear(int'(active_q));
      for (int sym = 0; sym < NSYM; sym++) b_weight[int'(active_q)][sym] = 1;
      b_yalpha[int'(active_q)] = 2 ** NRESP - 1;
      node(int'(active_q), 0, 0);
      for (int r = 0; r < NRESP; r++) branch(int'(active_q), 0, r, KIND_CHILD, values[i]);
      $display("child_range: CHILD %0d", values[i]);
      responses('{NRESP - 1});
      expect_one(ST_NO_MATCH, 0, 1, 1);
    end
  endtask

  task automatic t_timeout();
    int strays_before;
    tree_d1(0);
    peers_ready();
    cw.budget = SUM_W'(BUDGET_MAX);
    strays_before = stray_exp;
    // Response at t = T: in time.
    plan_at(0, .lat(TIMEOUT_CYC - 1), .yforce(1));
    expect_one(ST_OK, 5, 2, 1);
    // Response at t = T+1: TIMEOUT, and the late response is stray.
    plan_at(0, .lat(TIMEOUT_CYC), .yforce(1));
    expect_one(ST_TIMEOUT, 0, 2, 1);
    tick(4);
    if (stray_exp != strays_before + 1) fail("late response at t = T+1 not counted as stray");
    // Late at t = T+2, verdict taken at once: the walker is idle when it arrives.
    plan_at(0, .lat(TIMEOUT_CYC + 1), .yforce(1));
    expect_one(ST_TIMEOUT, 0, 2, 1);
    tick(4);
    if (stray_exp != strays_before + 2) fail("late response at t = T+2 not counted as stray");
    // x taken at t = T-1, response at t = T: in time.
    plan_at(0, .sx(TIMEOUT_CYC - 2), .lat(1), .yforce(1));
    expect_one(ST_OK, 5, 2, 1);
    // x taken at t = T: applied, but no response can be in time.
    plan_at(0, .sx(TIMEOUT_CYC - 1), .lat(1), .yforce(1));
    expect_one(ST_TIMEOUT, 0, 2, 1);
    // x never taken in t = 1..T: withdrawn, not applied (x_ready rises at t = T+1, too late).
    plan_at(0, .sx(TIMEOUT_CYC), .yforce(1));
    expect_one(ST_TIMEOUT, 0, 0, 0);
    // x stalled, response exactly at t = T.
    plan_at(0, .sx(3), .lat(TIMEOUT_CYC - 4), .yforce(1));
    expect_one(ST_OK, 5, 2, 1);
    plan_at(0, .sx(3), .lat(TIMEOUT_CYC - 3), .yforce(1));
    expect_one(ST_TIMEOUT, 0, 2, 1);
    // Mid-path: the counter restarts at every step.
    plan_at(0, .sx(5), .lat(TIMEOUT_CYC - 6), .yforce(0));
    plan_at(1, .sx(0), .lat(TIMEOUT_CYC - 1), .yforce(0));
    plan_at(2, .sx(TIMEOUT_CYC - 2), .lat(1), .yforce(0));
    expect_one(ST_OK, 17, 6, 3);
    plan_at(0, .lat(TIMEOUT_CYC - 1), .yforce(0));
    plan_at(1, .lat(TIMEOUT_CYC), .yforce(0));
    expect_one(ST_TIMEOUT, 3, 3, 2);
    plan_at(0, .yforce(0));
    plan_at(1, .yforce(0));
    plan_at(2, .sx(TIMEOUT_CYC + 1));
    expect_one(ST_TIMEOUT, 7, 3, 2);
    // With a slow sink the late response falls while the verdict is held.
    vready_mode = 1;
    plan_at(0, .lat(TIMEOUT_CYC + 1), .yforce(1));
    start_run(1);
    tick(TIMEOUT_CYC + 20);
    vready_mode = 2;
    wait_idle();
    if (held_verdict !== make_verdict(ST_TIMEOUT, 0, 2, 1)) fail("held TIMEOUT verdict");
    tick(4);
    if (stray_exp != strays_before + 6)
      fail($sformatf("stray count %0d after the late responses", stray_exp - strays_before));
  endtask

  task automatic t_stray();
    tree_d1(0);
    peers_ready();
    cw.budget = SUM_W'(BUDGET_MAX);
    // While idle.
    p_stray   = 50;
    tick(40);
    p_stray = 0;
    tick(4);
    // In the cycle x is taken, with a value that would end the experiment if it were taken:
    // 3 is illegal, 2 selects NONE at node 0.
    plan_at(0, .sx(2), .yforce(0), .stray_take(1), .stray_y(3));
    plan_at(1, .sx(1), .yforce(0), .stray_take(1), .stray_y(3));
    plan_at(2, .sx(4), .lat(3), .yforce(0), .stray_take(1), .stray_y(2));
    expect_one(ST_OK, 17, 6, 3);
    if (stray_by_kind[3] != 3) fail($sformatf("%0d strays in x-take cycles", stray_by_kind[3]));
    // While waiting for x_ready and while holding the verdict.
    p_stray = 60;
    vready_mode = 1;
    plan_at(0, .sx(20), .yforce(0));
    plan_at(1, .sx(9), .yforce(1));
    plan_at(2, .sx(3), .yforce(0));
    start_run(1);
    tick(80);
    vready_mode = 2;
    wait_idle();
    if (held_verdict !== make_verdict(ST_OK, 17, 6, 3)) fail("verdict with strays");
    // In CHECK cycles: BUDGET at the root, many times.
    cw.budget = SUM_W'(1);
    p_stray   = 70;
    run(40);
    cw.budget = SUM_W'(BUDGET_MAX);
    // Random strays through whole RUNs of random trees.
    machine_random();
    for (int i = 0; i < 20; i++) begin
      tree_random(0);
      peers_random(.stray(40), .timeout_pm(20));
      run($urandom_range(1, 4));
    end
    p_stray = 0;
    tick(4);
    for (int c = 0; c < 6; c++)
      if (stray_by_kind[c] == 0) fail($sformatf("no stray of kind %0d was exercised", c));
    // Saturation at 127, cleared by reset only.
    p_stray = 100;
    tick(300);
    p_stray = 0;
    tick(4);
    if (stray_exp != STRAY_MAX) fail("bench: stray count did not saturate");
    tree_d1(0);
    peers_ready();
    responses('{1});
    expect_one(ST_OK, 5, 2, 1);
    do_reset(2);
    tick(4);
    if (cw.stray_count != 0) fail("stray_count not cleared by reset");
  endtask

  task automatic t_latency();
    peers_ready();
    machine_random();
    for (int len = 1; len <= NODES; len++) begin
      tree_chain(0, len, WMAX);
      cw.budget = SUM_W'(len * WMAX);  // the path weight equals the budget: runs to the end
      expect_one(ST_OK, len % 32, len * WMAX, len);
      cw.budget = SUM_W'(len * WMAX - 1);  // the last symbol would exceed it: CHECK, BUDGET
      expect_one(ST_BUDGET, len - 1, (len - 1) * WMAX, len - 1);
      // A quiet RUN of one experiment that ends OK: its SUMMARY where the verdict would be.
      cw.budget = SUM_W'(len * WMAX);
      expect_summary(1, 1, 0, 3'd0, 0);
    end
    // BANK_ERROR in the first cycle of the last node, x taken at once (always-ready target).
    tree_chain(0, 5, 2);
    cw.budget = SUM_W'(BUDGET_MAX);
    upset(UP_HEADER, 0, 4, 0, -1);
    expect_one(ST_BANK_ERROR, 4, 10, 5);
    undo_upsets();
    // Back to back repeats of the longest chain.
    tree_chain(0, NODES, 1);
    cw.budget = SUM_W'(BUDGET_MAX);
    run(20);
    $display("latency: %0d always-ready experiments; verdict valid at start + 2L + %0d (entered",
             fast_count, worst_excess[0]);
    $display("latency:   node), + %0d (CHECK), + %0d (first-cycle BANK_ERROR, x taken)",
             worst_excess[1], worst_excess[2]);
    $display(
        "latency: RUN word to res valid = that + 2 through cmd_rx and res_tx: 2L+%0d, 2L+%0d (CHECK)",
        worst_excess[0] + 2, worst_excess[1] + 2);
    if (gap_cycles.size() > 0) begin
      int worst = 0;
      foreach (gap_cycles[i]) if (gap_cycles[i] > worst) worst = gap_cycles[i];
      $display("latency: repeat gap, verdict taken to next x valid: %0d cycles at worst (%0d gaps)",
               worst, gap_cycles.size());
      void'(check(worst == 2, "repeat gap of 2 cycles"));
    end
    if (fast_count < 3 * NODES) fail("too few always-ready experiments");
  endtask

  task automatic t_repeat();
    peers_ready();
    tree_d1(0);
    cw.budget = SUM_W'(BUDGET_MAX);
    responses('{1});
    run(1);
    for (int i = 0; i < 3; i++) plan_at(i, .yforce(1));
    run(3);
    run(2 ** RUN_W - 1);  // the largest count, default plans: y = table output
    machine_random();
    peers_random();
    run(17);
    tree_chain(0, 5, 2);
    cw.budget = SUM_W'(9);  // every repeat ends in BUDGET at node 4 without applying x
    run(6);
    cw.budget = SUM_W'(0);  // every repeat ends in BUDGET at the root
    peers_ready();
    run(9);
  endtask

  task automatic t_abort();
    tree_d1(0);
    machine_random();
    cw.budget = SUM_W'(BUDGET_MAX);
    peers_ready();
    // ABORT while idle has no effect.
    pulse_abort();
    run(4);
    // ABORT while waiting for x_ready in the second experiment: two verdicts.
    for (int i = 0; i < 10; i++) plan_at(i, .sx(6), .yforce(0));
    start_run(5);
    while (!(ms == MS_XW && exp_started_in_run() == 2)) tick();
    pulse_abort();
    wait_idle();
    if (verdicts_in_run() != 2) fail($sformatf("ABORT: %0d verdicts", verdicts_in_run()));
    // ABORT while waiting for the response.
    for (int i = 0; i < 10; i++) plan_at(i, .lat(8), .yforce(1));
    start_run(5);
    while (!(ms == MS_YW && exp_started_in_run() == 3)) tick();
    pulse_abort();
    wait_idle();
    if (verdicts_in_run() != 3) fail($sformatf("ABORT: %0d verdicts", verdicts_in_run()));
    // ABORT while the verdict is held (not taken).
    vready_mode = 1;
    start_run(10);
    while (!(ms == MS_VRD && exp_started_in_run() == 1)) tick();
    pulse_abort();
    tick(3);
    vready_mode = 2;
    wait_idle();
    if (verdicts_in_run() != 1) fail($sformatf("ABORT: %0d verdicts", verdicts_in_run()));
    // ABORT at a repeat boundary while a swap is pending (no repeat can start in that
    // cycle): the RUN ends with the verdict already taken.
    for (int i = 0; i < 10; i++) plan_at(i, .lat(2), .yforce(1));
    start_run(4);
    vready_mode = 1;
    while (!(ms == MS_VRD && rep > 0)) tick();
    swap_req = 1'b1;
    tick(2);
    vready_mode = 2;
    tick(2);
    if (ms != MS_GAP || !swap_req) fail("bench: not at a boundary with a swap pending");
    cw.run_abort = 1'b1;
    tick();
    cw.run_abort = 1'b0;
    swap_req = 1'b0;
    wait_idle();
    if (verdicts_in_run() != 1)
      fail($sformatf("ABORT at a boundary: %0d verdicts", verdicts_in_run()));
    request_swap();
    tick(3);
    // ABORT in the last experiment of a RUN and a normal RUN afterwards.
    plan_at(0, .lat(5), .yforce(1));
    start_run(1);
    while (ms != MS_YW) tick();
    pulse_abort();
    wait_idle();
    run(3);
    // Random ABORTs.
    peers_random();
    for (int i = 0; i < 30; i++) begin
      tree_random(0);
      start_run($urandom_range(1, 8));
      tick($urandom_range(0, 40));
      while (!(ms == MS_XW || ms == MS_YW || (ms == MS_VRD && !vs.ready)) && busy_exp) tick();
      if (busy_exp) pulse_abort();
      wait_idle();
    end
  endtask

  // Runs until the walker holds a verdict with more repeats to come, then takes it in the
  // next cycle and raises swap_req offset cycles after that cycle (negative: before).
  task automatic swap_at_boundary(input int offset);
    int taken_cycle;
    int flips;
    vready_mode = 1;
    while (!(ms == MS_VRD && rep > 0)) tick();
    if (offset < 0) begin
      swap_req = 1'b1;
      tick(-offset);
    end
    vready_mode = 2;  // ready high in the next cycle: the verdict is taken there
    flips = swap_count;
    tick();
    taken_cycle = cycle + 1;
    if (offset >= 0) begin
      tick(offset);
      swap_req = 1'b1;
    end
    while (swap_count == flips) tick();
    swap_req = 1'b0;
    // swap_cycle numbers the cycle whose edge flipped the pointer.
    if (offset <= 1 && swap_cycle != taken_cycle + 1)
      fail($sformatf(
           "swap raised at offset %0d: flip %0d cycles after the verdict was taken",
           offset,
           swap_cycle - taken_cycle
           ));
    if (offset == 2 && swap_cycle == taken_cycle + 2)
      fail("swap flipped in the cycle after the next experiment started");
  endtask

  // SWAP requested in the cycle the last response of an experiment is accepted (offset 0), or
  // one cycle later as cmd_rx raises it: the verdict is taken in the next cycle, the pointer
  // flips at the end of the cycle after that, and the next repeat runs on the new bank.
  task automatic swap_at_response(input int offset);
    int resp_cycle;
    int first_verdict;
    int flips;
    int old_bank;
    vready_mode = 2;
    for (int i = 0; i < 3; i++) plan_at(i, .lat(3), .yforce(1));
    first_verdict = verdict_bank.size();
    old_bank = int'(active_q);
    start_run(3);
    while (!(ms == MS_YW && drv_y_valid && drv_y_kind == 1)) tick();
    resp_cycle = cycle + 1;
    flips = swap_count;
    tick(offset);
    swap_req = 1'b1;
    while (swap_count == flips) tick();
    swap_req = 1'b0;
    if (swap_cycle != resp_cycle + 2)
      fail($sformatf(
           "swap raised %0d cycles after the last response: flip %0d cycles after it",
           offset,
           swap_cycle - resp_cycle
           ));
    wait_idle();
    if (verdict_bank[first_verdict] != old_bank || verdict_bank[first_verdict+1] == old_bank ||
        verdict_bank[first_verdict+2] == old_bank)
      fail("swap at the last response: experiments not on old, new, new bank");
  endtask

  task automatic t_swap();
    int first_verdict;
    tree_d1(0);
    tree_d2(1);
    peers_ready();
    cw.budget = SUM_W'(BUDGET_MAX);
    for (int i = 0; i < 400; i++) plan_at(i, .yforce(1));
    // While idle: taken at once.
    begin
      int flips = swap_count;
      swap_req = 1'b1;
      tick();
      if (swap_count != flips + 1) fail("swap while idle not taken in its first cycle");
      swap_req = 1'b0;
    end
    if (active_q != 1'b1) fail("bench: pointer");
    expect_one(ST_OK, 12, 4, 1);
    request_swap();
    tick(2);
    expect_one(ST_OK, 5, 2, 1);
    // While busy: a RUN of slow experiments, the swap waits for the boundary.
    for (int i = 0; i < 6; i++) plan_at(i, .sx(3), .lat(20), .yforce(1));
    first_verdict = verdict_bank.size();
    start_run(3);
    tick(10);
    request_swap();
    wait_idle();
    if (verdict_bank[first_verdict] != 0 || verdict_bank[first_verdict+1] != 1 ||
        verdict_bank[first_verdict+2] != 1)
      fail("swap during a RUN: experiments not on old, new, new bank");
    // Exactly at a repeat boundary: raised before, in, one and two cycles after the cycle the
    // verdict is taken.
    for (int offset = -2; offset <= 2; offset++) begin
      for (int i = 0; i < 10; i++) plan_at(i, .lat(2), .yforce(1));
      start_run(4);
      swap_at_boundary(offset);
      wait_idle();
    end
    swap_at_response(0);
    swap_at_response(1);
    // The last verdict of a RUN held while a swap waits.
    vready_mode = 1;
    start_run(1);
    tick(8);
    request_swap();
    tick(8);
    vready_mode = 2;
    wait_idle();
    // Swap twice: back to the first tree.
    begin
      int bank_now = int'(active_q);
      request_swap();
      tick(3);
      request_swap();
      tick(3);
      if (int'(active_q) != bank_now) fail("bench: pointer after two swaps");
    end
    // Random swaps while random RUNs go on; the trees of the shadow bank change meanwhile.
    machine_random();
    peers_random(.timeout_pm(5));
    for (int i = 0; i < 60; i++) begin
      tree_random(1 - int'(active_q));
      start_run($urandom_range(1, 6), 1'(i % 3 == 0));
      tick($urandom_range(0, 30));
      tree_random(1 - int'(active_q));
      request_swap($urandom_range(0, 20));
      wait_idle();
    end
  endtask

  // Trees VALIDATE would reject: the walker ends with NO_MATCH at the current node on a CHILD
  // naming an unused node (after a CHECK cycle on it), the node itself or a lower node, and at
  // node 0 on an unused root (CHECK cycle).
  task automatic t_bad_tree();
    int chain_sum;
    for (int pass = 0; pass < 2; pass++) begin
      tree_bad(0);
      tree_bad(1);
      unuse(1, 0);  // the shadow tree has every node but the root
      peers_ready();
      if (pass == 1) begin
        // Same stimulus with x stalls, slow responses, strays and a slow sink.
        vready_mode = 0;
        p_vready = 30;
        p_stray = 20;
        dir_jitter = 1'b1;
      end
      cw.budget = SUM_W'(40);
      // Bad arcs from the root after one step.
      responses('{1});
      expect_one(ST_NO_MATCH, 0, 2, 1);  // to an unused node
      responses('{2});
      expect_one(ST_NO_MATCH, 0, 2, 1);  // self arc
      // At a normal node after a good step.
      responses('{0, 0});
      expect_one(ST_NO_MATCH, 5, 3, 2);  // back arc to a used node
      responses('{0, 1});
      expect_one(ST_NO_MATCH, 5, 3, 2);  // self arc
      responses('{0, 3});
      expect_one(ST_NO_MATCH, 5, 3, 2);  // to an unused node
      responses('{0, 2, 0});
      expect_one(ST_OK, 17, 6, 3);  // the good path through the same nodes
      responses('{0, 2, 2});
      expect_one(ST_NO_MATCH, 7, 6, 3);  // back arc to the root
      // At sync nodes: branch 0, whatever the response; the other branches are good.
      responses('{3, 1});
      expect_one(ST_NO_MATCH, 12, 5, 2);  // back arc to a used node
      responses('{3, 0});
      expect_one(ST_NO_MATCH, 12, 5, 2);
      responses('{0, 2, 3, 2});
      expect_one(ST_NO_MATCH, 20, 8, 4);  // self arc
      responses('{0, 2, 1, 1});
      expect_one(ST_NO_MATCH, 25, 10, 4);  // to an unused node
      // The bad arc ends the experiment before the budget check of the node it names, which
      // has no meaning: NO_MATCH even where that node's symbol would exceed the budget.
      cw.budget = SUM_W'(2);
      responses('{1});
      expect_one(ST_NO_MATCH, 0, 2, 1);
      cw.budget = SUM_W'(3);
      responses('{0, 0});
      expect_one(ST_NO_MATCH, 5, 3, 2);  // node 2 (x3, weight 4) would exceed it
      responses('{0, 1});
      expect_one(ST_NO_MATCH, 5, 3, 2);  // node 5 again (weight 1) would exceed it
      cw.budget = SUM_W'(8);
      responses('{0, 2, 3, 0});
      expect_one(ST_NO_MATCH, 20, 8, 4);  // sum = budget, self arc at the sync node
      // A bad arc reached by several repeats of one RUN.
      cw.budget = SUM_W'(40);
      for (int i = 0; i < 3; i++) plan_at(2 * i, .yforce(0));
      for (int i = 0; i < 3; i++) plan_at(2 * i + 1, .yforce(1));
      run(3);
      if (held_verdict !== make_verdict(ST_NO_MATCH, 5, 3, 2)) fail("repeats: last verdict");
      // Unused root on the other bank: NO_MATCH at node 0 without applying a symbol, also with
      // a budget of 0 (no budget check of a node that holds nothing) and over repeats.
      request_swap();
      tick(3);
      expect_one(ST_NO_MATCH, 0, 0, 0);
      cw.budget = SUM_W'(0);
      expect_one(ST_NO_MATCH, 0, 0, 0);
      cw.budget = SUM_W'(BUDGET_MAX);
      run(4);
      if (held_verdict !== make_verdict(ST_NO_MATCH, 0, 0, 0)) fail("unused root: repeats");
      tree_clear(1 - int'(active_q));  // a cleared bank behind the root
      request_swap();
      tick(3);
      expect_one(ST_NO_MATCH, 0, 0, 0);
      if (active_q != 1'b0) fail("bench: pointer after the unused-root checks");
      // The longest path: NODES symbols, then a back arc to the root or a self arc.
      tree_chain(0, NODES, 1);
      chain_sum = NODES;
      for (int r = 0; r < NRESP; r++) branch(0, NODES - 1, r, KIND_CHILD, 0);
      expect_one(ST_NO_MATCH, NODES - 1, chain_sum, NODES);
      for (int r = 0; r < NRESP; r++) branch(0, NODES - 1, r, KIND_CHILD, NODES - 1);
      expect_one(ST_NO_MATCH, NODES - 1, chain_sum, NODES);
      // Mid-chain back arc at a sync node (node 11) and a normal node (node 10).
      tree_chain(0, NODES, 2);
      for (int r = 0; r < NRESP; r++) branch(0, 11, r, KIND_CHILD, 4);
      expect_one(ST_NO_MATCH, 11, 24, 12);
      for (int r = 0; r < NRESP; r++) branch(0, 10, r, KIND_CHILD, 10);
      expect_one(ST_NO_MATCH, 10, 22, 11);
    end
    dir_jitter = 1'b0;
    // Random faulty trees on both banks, random peers, budgets and swaps.
    machine_random();
    for (int i = 0; i < 150; i++) begin
      if (i % 20 == 0) machine_random();
      peers_random(.stall_pct(40), .max_stall(6), .max_lat(6), .timeout_pm(10), .stray(20),
                   .vready($urandom_range(20, 100)));
      cw.budget = SUM_W'(($urandom_range(0, 3) == 0) ? $urandom_range(0, 40) : BUDGET_MAX);
      tree_random_bad(0);
      tree_random_bad(1);
      start_run($urandom_range(1, 5));
      if ($urandom_range(0, 3) == 0) request_swap($urandom_range(0, 30));
      wait_idle();
    end
    if (status_seen[ST_NO_MATCH] == 0) fail("no NO_MATCH verdict seen");
  endtask

  // run_start in a cycle where a swap is pending (cmd_rx never sends both, as SWAP stalls
  // the commands after it): the swap is taken first and the whole RUN runs on the new bank.
  task automatic t_start_with_swap();
    tree_d1(0);
    tree_d2(1);
    peers_ready();
    cw.budget = SUM_W'(BUDGET_MAX);
    for (int round = 0; round < 4; round++) begin
      int first_verdict = verdict_bank.size();
      int new_bank = 1 - int'(active_q);
      int flips = swap_count;
      for (int i = 0; i < 8; i++) plan_at(i, .yforce(1));
      wait_idle();
      swap_req = 1'b1;
      cw.run_start = 1'b1;
      cw.run_count = RUN_W'(round + 1);
      cw.run_quiet = 1'(round % 2);
      tick();
      cw.run_start = 1'b0;
      while (swap_count == flips) tick();
      swap_req = 1'b0;
      wait_idle();
      if (verdict_bank.size() - first_verdict != round + 1)
        fail($sformatf(
             "RUN %0d with a swap pending: %0d verdicts",
             round + 1,
             verdict_bank.size() - first_verdict
             ));
      foreach (verdict_bank[i])
      if (i >= first_verdict && verdict_bank[i] != new_bank)
        fail("RUN started with a swap pending ran on the old bank");
    end
  endtask

  task automatic t_reset();
    machine_random();
    for (int i = 0; i < 60; i++) begin
      tree_random(0);
      tree_random(1);
      peers_random(.timeout_pm(i % 3 == 0 ? 200 : 0));
      cw.budget = SUM_W'($urandom_range(0, 3) == 0 ? $urandom_range(0, 40) : BUDGET_MAX);
      start_run($urandom_range(1, 8));
      if (i % 4 == 1) request_swap($urandom_range(0, 10));
      // Reset in whatever state the walker is in (x wait, y wait, verdict, boundary).
      tick($urandom_range(0, (i % 3 == 0) ? 700 : 60));
      do_reset($urandom_range(1, 3));
      // The reset state is checked by the monitor in every cycle from here on: idle, busy
      // low, fail low, repeats 0, stray count 0, walker_idle high, rd_bank = bank A.
      tick(3);
      if (active_q != 1'b0) fail("bench: pointer after reset");
      if (x_valid || vs.valid || busy || cw.busy || cw.repeats_left != 0 || cw.fail ||
          cw.state != WS_IDLE || int'(cw.stray_count) != stray_exp || !wb.walker_idle)
        fail("walker not in its reset state");
      // Back in operation.
      run($urandom_range(1, 3));
    end
  endtask

  // Parity faults found by the walker: BANK_ERROR at the entered node at the end of its first
  // cycle, with x taken there (applied, response stray) or not (withdrawn). Each row: the
  // upset, the responses, the x stall of the faulty node's step, and the verdict by hand.
  typedef struct {
    string what;
    upset_kind_t kind;
    int index;
    int resp;
    int which;
    int ny;
    int ys[4];
    int fstep;  // the step of the faulty node
    int stall;  // x_ready low for this many cycles at the faulty node (0: taken at once)
    logic [2:0] status;
    int leaf;
    int sum;
    int steps;
  } be_case_t;

  // verilog_format: off
  be_case_t be_table[$] = '{
      '{"root header sync, x taken",
        UP_HEADER, 0, 0, 1, 1, '{1, 0, 0, 0}, 0, 0, ST_BANK_ERROR, 0, 2, 1},
      '{"root header sync, x not taken",
        UP_HEADER, 0, 0, 1, 1, '{1, 0, 0, 0}, 0, 2, ST_BANK_ERROR, 0, 0, 0},
      '{"root header parity bit",
        UP_HEADER, 0, 0, -1, 1, '{1, 0, 0, 0}, 0, 0, ST_BANK_ERROR, 0, 2, 1},
      '{"root symbol bit: x0 presented",
        UP_HEADER, 0, 0, 2, 1, '{1, 0, 0, 0}, 0, 0, ST_BANK_ERROR, 0, 1, 1},
      '{"root slot not selected (NONE value)",
        UP_SLOT, 0, 2, 0, 1, '{1, 0, 0, 0}, 0, 0, ST_BANK_ERROR, 0, 2, 1},
      '{"root slot kind bit, x not taken",
        UP_SLOT, 0, 1, VAL_W, 1, '{1, 0, 0, 0}, 0, 1, ST_BANK_ERROR, 0, 0, 0},
      '{"root slot parity bit",
        UP_SLOT, 0, 3, -1, 1, '{1, 0, 0, 0}, 0, 0, ST_BANK_ERROR, 0, 2, 1},
      '{"weight of the root's symbol, parity bit",
        UP_WEIGHT, 1, 0, -1, 1, '{1, 0, 0, 0}, 0, 0, ST_BANK_ERROR, 0, 2, 1},
      '{"weight of the root's symbol, bit 0: 3 applied",
        UP_WEIGHT, 1, 0, 0, 1, '{1, 0, 0, 0}, 0, 0, ST_BANK_ERROR, 0, 3, 1},
      // 2.0: a fault in a symbol no node uses counts too (the table is corrupt).
      '{"weight of an unused symbol",
        UP_WEIGHT, 3, 0, 2, 1, '{1, 0, 0, 0}, 0, 0, ST_BANK_ERROR, 0, 2, 1},
      '{"alphabet parity bit",
        UP_YALPHA, 0, 0, -1, 1, '{1, 0, 0, 0}, 0, 0, ST_BANK_ERROR, 0, 2, 1},
      '{"alphabet bit 3, x not taken",
        UP_YALPHA, 0, 0, 3, 1, '{1, 0, 0, 0}, 0, 3, ST_BANK_ERROR, 0, 0, 0},
      '{"child header symbol bit (sync node 3)",
        UP_HEADER, 3, 0, 2, 1, '{0, 0, 0, 0}, 1, 0, ST_BANK_ERROR, 3, 4, 2},
      '{"child header, x not taken",
        UP_HEADER, 3, 0, -1, 1, '{0, 0, 0, 0}, 1, 2, ST_BANK_ERROR, 3, 2, 1},
      '{"unused slot 3 of sync node 3",
        UP_SLOT, 3, 3, 4, 1, '{0, 0, 0, 0}, 1, 0, ST_BANK_ERROR, 3, 3, 2},
      '{"slot 1 of node 7",
        UP_SLOT, 7, 1, -1, 2, '{0, 0, 0, 0}, 2, 0, ST_BANK_ERROR, 7, 6, 3},
      '{"header of sync node 20",
        UP_HEADER, 20, 0, 1, 3, '{0, 0, 2, 0}, 3, 0, ST_BANK_ERROR, 20, 9, 4},
      '{"header of sync node 20, x not taken",
        UP_HEADER, 20, 0, 2, 3, '{0, 0, 2, 0}, 3, 1, ST_BANK_ERROR, 20, 6, 3},
      // 2.0: found in the root's first cycle, from the copy.
      '{"weight of x2, used at node 7",
        UP_WEIGHT, 2, 0, 1, 1, '{0, 0, 0, 0}, 0, 0, ST_BANK_ERROR, 0, 2, 1},
      '{"a node off the path: no error",
        UP_HEADER, 4, 0, 2, 1, '{1, 0, 0, 0}, 0, 0, ST_OK, 5, 2, 1},
      '{"a slot of an unused node: no error",
        UP_SLOT, 9, 0, 1, 3, '{0, 0, 0, 0}, 0, 0, ST_OK, 17, 6, 3}
  };
  // verilog_format: on

  task automatic t_bank_error();
    tree_d1(0);
    tree_d2(1);
    cw.budget = SUM_W'(40);
    for (int pass = 0; pass < 2; pass++) begin
      peers_ready();
      if (pass == 1) begin
        vready_mode = 0;
        p_vready = 40;
        p_stray = 15;
      end
      foreach (be_table[i]) begin
        be_case_t be_row = be_table[i];
        int strays_before = stray_exp;
        upset(be_row.kind, 0, be_row.index, be_row.resp, be_row.which);
        for (int k = 0; k < be_row.ny; k++)
        plan_at(k, .sx((k == be_row.fstep) ? be_row.stall : 0), .lat(2), .yforce(be_row.ys[k]));
        if (be_row.fstep >= be_row.ny) plan_at(be_row.fstep, .sx(be_row.stall), .lat(2));
        // The faulty node's x, if taken, gets its response two cycles later: stray.
        expect_one(be_row.status, be_row.leaf, be_row.sum, be_row.steps);
        void'(check(
            b_valid[0] == (be_row.status != ST_BANK_ERROR),
            {
              be_row.what, ": validated flag after the verdict"
            }
        ));
        if (pass == 0 && be_row.status == ST_BANK_ERROR && be_row.stall == 0) begin
          tick(4);
          void'(check(stray_exp == strays_before + 1, {be_row.what, ": late response not stray"}));
        end
        // No further RUN starts on the bank: the next RUN ends without an experiment.
        if (be_row.status == ST_BANK_ERROR) run(3, 0);
        undo_upsets();
      end
    end
    // A RUN of 5: the first experiment ends in BANK_ERROR, the other four are cancelled.
    peers_ready();
    upset(UP_SLOT, 0, 7, 0, 2);
    for (int i = 0; i < 10; i++) plan_at(i, .yforce(0));
    run(5, 1);
    if (held_verdict !== make_verdict(ST_BANK_ERROR, 7, 6, 3)) fail("RUN 5: BANK_ERROR verdict");
    undo_upsets();
    // The fault is reached by the third experiment only: three verdicts.
    upset(UP_HEADER, 0, 7, 0, -1);
    plan_at(0, .yforce(1));
    plan_at(1, .yforce(1));
    plan_at(2, .yforce(0));
    plan_at(3, .yforce(0));
    vready_mode = 0;
    p_vready = 50;
    run(6, 3);
    undo_upsets();
    // The fault applied at a boundary, before the fourth experiment of a RUN of 8.
    peers_ready();
    hook_exp = exp_started + 4;
    hook_upsets.push_back('{kind: UP_YALPHA, bk: 0, index: 0, resp: 0, which: 0});
    run(8, 4);
    if (held_verdict !== make_verdict(ST_BANK_ERROR, 0, 2, 1)) fail("hooked upset: verdict");
    undo_upsets();
    // On bank 1 after a swap: bank_err clears bank 1's flag only.
    request_swap();
    tick(3);
    upset(UP_SLOT, 1, 1, 3, 1);
    responses('{2, 1});
    expect_one(ST_BANK_ERROR, 1, 11, 2);
    void'(check(!b_valid[1] && b_valid[0], "bank_err cleared the flag of the walker's bank"));
    undo_upsets();
    request_swap();
    tick(3);
    if (bank_err_count == 0) fail("no BANK_ERROR seen");
  endtask

  // Upsets during an experiment, in parts it has not used yet: found at the next entered node.
  typedef struct {
    string what;
    upset_kind_t kind;
    int index;
    int resp;
    int which;
    int ny;
    int ys[4];
    int at_step;  // the upset lands while this step waits (for x_ready when x_wait, else for y)
    bit x_wait;
    logic [2:0] status;
    int leaf;
    int sum;
    int steps;
  } midrun_case_t;

  // verilog_format: off
  midrun_case_t midrun_table[$] = '{
      // 2.0: node 7's header was read into node 3's candidate, the weights and the alphabet
      // into the copies, before the upsets: the experiment goes on with the good copies.
      '{"header of node 7, at node 3 (after its candidate read)",
        UP_HEADER, 7, 0, -1, 3, '{0, 0, 0, 0}, 1, 0, ST_OK, 17, 6, 3},
      '{"node 7 symbol x2 -> x3, x wait at node 3 (after its candidate read)",
        UP_HEADER, 7, 0, 2, 3, '{0, 0, 0, 0}, 1, 1, ST_OK, 17, 6, 3},
      '{"weight of x2, at node 3 (after the copy)",
        UP_WEIGHT, 2, 0, 0, 3, '{0, 0, 0, 0}, 1, 0, ST_OK, 17, 6, 3},
      '{"alphabet parity, at the root (after the copy)",
        UP_YALPHA, 0, 0, -1, 3, '{0, 0, 0, 0}, 0, 0, ST_OK, 17, 6, 3},
      '{"header of node 20, at node 3 (read at node 7's entry)",
        UP_HEADER, 20, 0, -1, 4, '{0, 0, 2, 0}, 1, 0, ST_BANK_ERROR, 20, 9, 4},
      '{"slot of node 7, at node 3 (read at node 7's entry)",
        UP_SLOT, 7, 0, -1, 3, '{0, 0, 0, 0}, 1, 0, ST_BANK_ERROR, 7, 6, 3},
      '{"slot of node 3, at node 3 (after its entry)",
        UP_SLOT, 3, 0, 1, 3, '{0, 0, 0, 0}, 1, 0, ST_OK, 17, 6, 3},
      '{"slot of sync node 20, at node 7",
        UP_SLOT, 20, 3, 1, 4, '{0, 0, 2, 1}, 2, 0, ST_BANK_ERROR, 20, 9, 4},
      '{"header of node 4 off the path, at node 3",
        UP_HEADER, 4, 0, 0, 2, '{0, 3, 0, 0}, 1, 0, ST_ILLEGAL_Y, 3, 3, 2},
      '{"slot of node 7 off the path, at node 3",
        UP_SLOT, 4, 0, 0, 3, '{0, 0, 0, 0}, 1, 0, ST_OK, 17, 6, 3}
  };
  // verilog_format: on

  task automatic t_upset_midrun();
    tree_d1(0);
    cw.budget = SUM_W'(40);
    for (int pass = 0; pass < 2; pass++) begin
      peers_ready();
      if (pass == 1) begin
        vready_mode = 0;
        p_vready = 40;
        p_stray = 15;
      end
      foreach (midrun_table[i]) begin
        midrun_case_t midrun_row = midrun_table[i];
        logic [31:0] want;
        want = make_verdict(midrun_row.status, 8'(midrun_row.leaf), 13'(midrun_row.sum),
                            6'(midrun_row.steps));
        for (int k = 0; k < midrun_row.ny; k++)
        plan_at(k, .sx((k == midrun_row.at_step && midrun_row.x_wait) ? 8 : 0),
                .lat((k == midrun_row.at_step) ? 8 : 1), .yforce(midrun_row.ys[k]));
        start_run(1);
        while (!(step_index == midrun_row.at_step && (midrun_row.x_wait ? ms == MS_XW : ms == MS_YW)))
        tick();
        tick(2);
        upset_midrun(midrun_row.kind, 0, midrun_row.index, midrun_row.resp, midrun_row.which);
        wait_idle();
        if (held_verdict !== want)
          fail($sformatf(
               "%s: verdict %s, hand-computed %s", midrun_row.what, vstr(held_verdict), vstr(want)
               ));
        void'(check(1'b1, midrun_row.what));
        undo_upsets();
      end
    end
  endtask

  // The CHECK path: a node decided on but not entered (unused root or child: NO_MATCH; root or
  // child over budget: BUDGET) costs one CHECK cycle on its header, and for BUDGET the weight
  // compared; a fault there turns the verdict into BANK_ERROR at that node.
  typedef struct {
    string what;
    int budget;
    int unused_root;
    int up_kind;  // -1 none, else an upset_kind_t
    int index;
    int resp;
    int which;
    int ny;
    int ys[2];
    logic [2:0] status;
    int leaf;
    int sum;
    int steps;
  } check_case_t;

  // verilog_format: off
  check_case_t check_table[$] = '{
      '{"unused root",
        40, 1, -1, 0, 0, 0, 0, '{0, 0}, ST_NO_MATCH, 0, 0, 0},
      '{"unused root, header sync bit",
        40, 1, UP_HEADER, 0, 0, 1, 0, '{0, 0}, ST_BANK_ERROR, 0, 0, 0},
      '{"unused root, header parity",
        40, 1, UP_HEADER, 0, 0, -1, 0, '{0, 0}, ST_BANK_ERROR, 0, 0, 0},
      '{"unused root, used bit: entered",
        40, 1, UP_HEADER, 0, 0, 0, 1, '{0, 0}, ST_BANK_ERROR, 0, 1, 1},
      '{"root over budget",
        1, 0, -1, 0, 0, 0, 0, '{0, 0}, ST_BUDGET, 0, 0, 0},
      '{"root over budget, header",
        1, 0, UP_HEADER, 0, 0, 1, 0, '{0, 0}, ST_BANK_ERROR, 0, 0, 0},
      '{"root over budget, weight parity",
        1, 0, UP_WEIGHT, 1, 0, -1, 0, '{0, 0}, ST_BANK_ERROR, 0, 0, 0},
      '{"root over budget, weight bit",
        1, 0, UP_WEIGHT, 1, 0, 3, 0, '{0, 0}, ST_BANK_ERROR, 0, 0, 0},
      '{"root over budget, slot: not checked",
        1, 0, UP_SLOT, 0, 2, 0, 0, '{0, 0}, ST_BUDGET, 0, 0, 0},
      // 2.0: the copies are checked in the CHECK cycle too.
      '{"root over budget, alphabet copy",
        1, 0, UP_YALPHA, 0, 0, -1, 0, '{0, 0}, ST_BANK_ERROR, 0, 0, 0},
      '{"unused child",
        40, 0, -1, 0, 0, 0, 1, '{0, 0}, ST_NO_MATCH, 0, 2, 1},
      '{"unused child, header symbol bit",
        40, 0, UP_HEADER, 5, 0, 3, 1, '{0, 0}, ST_BANK_ERROR, 5, 2, 1},
      '{"unused child, header parity",
        40, 0, UP_HEADER, 5, 0, -1, 1, '{0, 0}, ST_BANK_ERROR, 5, 2, 1},
      '{"unused child, used bit: entered",
        40, 0, UP_HEADER, 5, 0, 0, 1, '{0, 0}, ST_BANK_ERROR, 5, 3, 2},
      '{"unused child, its slot: not checked",
        40, 0, UP_SLOT, 5, 1, 0, 1, '{0, 0}, ST_NO_MATCH, 0, 2, 1},
      '{"child over budget",
        5, 0, -1, 0, 0, 0, 1, '{1, 0}, ST_BUDGET, 6, 2, 1},
      '{"child over budget, header",
        5, 0, UP_HEADER, 6, 0, 1, 1, '{1, 0}, ST_BANK_ERROR, 6, 2, 1},
      // 2.0: the weight copy is checked from the root's first cycle on.
      '{"child over budget, weight parity: found at the root",
        5, 0, UP_WEIGHT, 3, 0, -1, 1, '{1, 0}, ST_BANK_ERROR, 0, 2, 1},
      '{"child over budget, its slot: not checked",
        5, 0, UP_SLOT, 6, 0, -1, 1, '{1, 0}, ST_BUDGET, 6, 2, 1},
      '{"child at the budget: entered",
        6, 0, -1, 0, 0, 0, 2, '{1, 3}, ST_OK, 8, 6, 2},
      '{"unused child of a sync node",
        40, 0, -1, 0, 0, 0, 2, '{3, 1}, ST_NO_MATCH, 2, 3, 2},
      '{"unused child of a sync node, header",
        40, 0, UP_HEADER, 9, 0, 2, 2, '{3, 2}, ST_BANK_ERROR, 9, 3, 2}
  };
  // verilog_format: on

  task automatic t_check();
    for (int pass = 0; pass < 2; pass++) begin
      peers_ready();
      if (pass == 1) begin
        vready_mode = 0;
        p_vready = 40;
        p_stray = 25;
      end
      foreach (check_table[i]) begin
        check_case_t check_row = check_table[i];
        int ys[$];
        tree_c1(0);
        if (check_row.unused_root != 0) unuse(0, 0);
        if (check_row.up_kind >= 0)
          upset(upset_kind_t'(check_row.up_kind), 0, check_row.index, check_row.resp,
                check_row.which);
        cw.budget = SUM_W'(check_row.budget);
        for (int k = 0; k < check_row.ny; k++) ys.push_back(check_row.ys[k]);
        responses(ys);
        expect_one(check_row.status, check_row.leaf, check_row.sum, check_row.steps);
        undo_upsets();
      end
    end
    // Repeats of CHECK verdicts back to back, and a quiet RUN of them.
    peers_ready();
    tree_c1(0);
    cw.budget = SUM_W'(1);
    run(12);
    expect_summary(5, 5, 5, ST_BUDGET, 0);
  endtask

  // Quiet RUNs: only non-OK verdicts are offered, then exactly one SUMMARY as the last word.
  task automatic t_quiet();
    tree_d1(0);
    tree_d2(1);
    peers_ready();
    cw.budget = SUM_W'(40);
    // All OK.
    for (int i = 0; i < 20; i++) plan_at(i, .yforce(1));
    expect_summary(20, 20, 0, 3'd0, 0);
    // Quiet RUN 3, the second experiment not OK (the spec's diagram).
    plan_at(0, .yforce(1));
    plan_at(1, .yforce(2));
    plan_at(2, .yforce(1));
    expect_summary(3, 3, 1, ST_NO_MATCH, 0);
    // The first non-OK is recorded, later ones counted; the last experiment non-OK.
    plan_at(0, .yforce(0));
    plan_at(1, .yforce(3));  // ILLEGAL_Y at sync node 3
    plan_at(2, .yforce(1));
    plan_at(3, .yforce(3));  // ILLEGAL_Y at the root
    plan_at(4, .yforce(0));
    plan_at(5, .yforce(0));
    plan_at(6, .yforce(1));  // NO_MATCH at node 7
    expect_summary(4, 4, 3, ST_ILLEGAL_Y, 3);
    // A quiet RUN of one non-OK experiment, and with a slow sink.
    plan_at(0, .mute(1));
    expect_summary(1, 1, 1, ST_TIMEOUT, 0);
    vready_mode = 0;
    p_vready = 25;
    for (int i = 0; i < 12; i++) plan_at(i, .yforce((i % 3 == 0) ? 2 : 1));
    expect_summary(12, 12, 4, ST_NO_MATCH, 0);
    // BUDGET at the root (CHECK), quiet.
    peers_ready();
    cw.budget = SUM_W'(0);
    expect_summary(3, 3, 3, ST_BUDGET, 0);
    cw.budget = SUM_W'(40);
    // A quiet RUN ended by a BANK_ERROR: the third experiment reaches the fault.
    upset(UP_HEADER, 0, 7, 0, 1);
    plan_at(0, .yforce(1));
    plan_at(1, .yforce(1));
    plan_at(2, .yforce(0));
    plan_at(3, .yforce(0));
    expect_summary(10, 3, 1, ST_BANK_ERROR, 7);
    undo_upsets();
    // Quiet RUN across a swap at a boundary: it continues on the other bank.
    for (int i = 0; i < 6; i++) plan_at(i, .lat(3), .yforce(1));
    start_run(6, 1'b1);
    tick(10);
    request_swap();
    wait_idle();
    request_swap();
    tick(3);
    // A non-quiet RUN afterwards behaves as before.
    for (int i = 0; i < 3; i++) plan_at(i, .yforce(2));
    run(3);
  endtask

  // A quiet RUN of 255 experiments with every walker status, the BANK_ERROR last.
  task automatic t_quiet_255();
    int seen_before[8];
    machine_random();
    tree_random(0);
    b_yalpha[0] = 4'b0111;  // response 3 is illegal
    branch(0, 0, 2, KIND_NONE, 0);  // response 2 at the root: NO_MATCH
    peers_random(.stall_pct(20), .max_stall(3), .max_lat(3), .timeout_pm(20), .stray(10),
                 .vready(70));
    pr_illegal_pct = 12;
    foreach (status_seen[i]) seen_before[i] = status_seen[i];
    cw.budget = SUM_W'(BUDGET_MAX);
    hook_exp  = exp_started + 255;
    hook_upsets.push_back('{kind: UP_YALPHA, bk: 0, index: 0, resp: 0, which: -1});
    start_run(255, 1'b1);
    // The budget changes live: some experiments start with a budget below the root's weight.
    fork
      begin
        while (busy_exp && exp_started_in_run() < 250) begin
          tick($urandom_range(5, 60));
          cw.budget = SUM_W'(($urandom_range(0, 5) == 0) ? 0 : BUDGET_MAX);
        end
        cw.budget = SUM_W'(BUDGET_MAX);
      end
    join_none
    wait_idle();
    cw.budget = SUM_W'(BUDGET_MAX);
    if (run_completed != 255) fail($sformatf("quiet RUN 255: %0d completed", run_completed));
    for (int s = 0; s < 8; s++)
      if (s != int'(ST_LIN_MISMATCH) && s != int'(ST_SUMMARY) && status_seen[s] == seen_before[s])
        fail($sformatf("quiet RUN 255: no verdict of status %0d", s));
    $display("quiet RUN 255: %0d non-OK, SUMMARY %s", run_non_ok, vstr(held_summary));
    undo_upsets();
  endtask

  // ABORT of a quiet RUN at every point: the running experiment ends (shown if not OK), then the
  // SUMMARY; ABORT while the SUMMARY is held changes nothing.
  task automatic t_quiet_abort();
    tree_d1(0);
    peers_ready();
    cw.budget = SUM_W'(40);
    // While waiting for x_ready in the third experiment (OK): SUMMARY of 3.
    for (int i = 0; i < 10; i++) plan_at(i, .sx(5), .yforce(1));
    start_run(8, 1'b1);
    while (!(ms == MS_XW && exp_started_in_run() == 3)) tick();
    pulse_abort();
    wait_idle();
    void'(check(held_summary === make_summary(3, 0, 0, 0), "ABORT in x wait: SUMMARY"));
    // While a non-OK verdict is held: the verdict, then the SUMMARY.
    for (int i = 0; i < 10; i++) plan_at(i, .yforce(2));
    start_run(8, 1'b1);
    while (exp_started_in_run() != 2) tick();
    vready_mode = 1;
    while (ms != MS_VRD) tick();
    pulse_abort();
    tick(2);
    vready_mode = 2;
    wait_idle();
    void'(check(held_summary === make_summary(2, 2, ST_NO_MATCH, 0), "ABORT, verdict held"));
    // In the cycle a repeat could start, after a shown verdict: no repeat starts.
    vready_mode = 1;
    for (int i = 0; i < 10; i++) plan_at(i, .yforce(2));
    start_run(8, 1'b1);
    while (!(ms == MS_VRD && exp_started_in_run() == 1)) tick();
    vready_mode = 2;
    tick();  // ready high in this cycle: the verdict is taken here
    tick();  // the cycle a repeat could start
    if (ms != MS_GAP) fail("bench: not at the boundary");
    pulse_abort();
    wait_idle();
    void'(check(held_summary === make_summary(1, 1, ST_NO_MATCH, 0), "ABORT at the boundary"));
    // In the cycle an OK verdict would have been offered (repeats left), and in the next one.
    for (int offset = 0; offset < 2; offset++) begin
      for (int i = 0; i < 10; i++) plan_at(i, .yforce(1));
      start_run(8, 1'b1);
      while (!(ms == MS_YW && exp_started_in_run() == 2)) tick();
      while (ms == MS_YW) tick();
      // Now in the cycle that would offer the verdict of experiment 2.
      tick(offset);
      pulse_abort();
      wait_idle();
      void'(check(
          held_summary === make_summary(
              2, 0, 0, 0
          ),
          $sformatf(
              "ABORT at the skipped verdict + %0d", offset)
      ));
    end
    // While the SUMMARY is held, and after the RUN.
    vready_mode = 1;
    for (int i = 0; i < 10; i++) plan_at(i, .yforce(1));
    start_run(2, 1'b1);
    while (ms != MS_SUM) tick();
    pulse_abort();
    tick(3);
    vready_mode = 2;
    wait_idle();
    void'(check(held_summary === make_summary(2, 0, 0, 0), "ABORT with the SUMMARY held"));
    pulse_abort();
    // Random ABORTs of quiet RUNs.
    machine_random();
    peers_random();
    for (int i = 0; i < 40; i++) begin
      tree_random(0);
      start_run($urandom_range(1, 8), 1'b1);
      tick($urandom_range(0, 60));
      if (busy_exp) pulse_abort();
      wait_idle();
    end
  endtask

  // ABORT in the very cycle a repeat could start (non-quiet): no repeat starts, busy falls at
  // the end of that cycle.
  task automatic t_abort_boundary();
    tree_d1(0);
    cw.budget = SUM_W'(40);
    for (int round = 0; round < 6; round++) begin
      peers_ready();
      for (int i = 0; i < 10; i++) plan_at(i, .yforce(round % 3));
      start_run(5);
      while (exp_started_in_run() != 1 + round % 3) tick();
      vready_mode = 1;
      while (ms != MS_VRD) tick();
      vready_mode = 2;
      tick();
      tick();
      if (ms != MS_GAP) fail("bench: not at the boundary");
      pulse_abort();
      wait_idle();
      if (verdicts_in_run() != 1 + round % 3)
        fail($sformatf("ABORT at the boundary: %0d verdicts", verdicts_in_run()));
    end
  endtask

  // fail: set by every non-OK verdict (shown or not), never by OK, cleared only by fail_clr,
  // which loses against a non-OK verdict made at the same edge; reset clears it. The monitor
  // compares fail with its own model in every cycle.
  task automatic t_fail();
    int rises_before;
    tree_d1(0);
    peers_ready();
    cw.budget = SUM_W'(40);
    rises_before = fail_rise_count;
    responses('{1});
    expect_one(ST_OK, 5, 2, 1);
    void'(check(!cw.fail, "fail after OK"));
    // Every non-OK status, each cleared before the next.
    responses('{2});
    expect_one(ST_NO_MATCH, 0, 2, 1);
    pulse_fail_clr();
    responses('{3});
    expect_one(ST_ILLEGAL_Y, 0, 2, 1);
    pulse_fail_clr();
    plan_at(0, .mute(1));
    expect_one(ST_TIMEOUT, 0, 2, 1);
    pulse_fail_clr();
    cw.budget = SUM_W'(0);
    expect_one(ST_BUDGET, 0, 0, 0);
    cw.budget = SUM_W'(40);
    pulse_fail_clr();
    upset(UP_HEADER, 0, 0, 0, -1);
    expect_one(ST_BANK_ERROR, 0, 2, 1);
    undo_upsets();
    pulse_fail_clr();
    void'(check(fail_rise_count == rises_before + 5, "fail rose once per non-OK verdict"));
    // OK and quiet OK do not set it; a quiet non-OK does.
    for (int i = 0; i < 5; i++) plan_at(i, .yforce(1));
    expect_summary(5, 5, 0, 3'd0, 0);
    void'(check(!cw.fail, "fail after a quiet all-OK RUN"));
    // fail_clr at the edge of a non-OK verdict: stays high. With always-ready peers the verdict
    // of one step is made at the edge ending cycle start + 2.
    for (int offset = 0; offset < 5; offset++) begin
      pulse_fail_clr();
      responses('{2});
      start_run(1, 1'(offset % 2));
      // Now in cycle start + 1 (x valid); the verdict is made at the end of start + 2.
      tick(offset);
      pulse_fail_clr();
      wait_idle();
      void'(check(
          cw.fail == (offset <= 1),
          $sformatf(
              "fail after fail_clr at start + %0d and NO_MATCH", 1 + offset)
      ));
    end
    // fail_clr at the edge of an OK verdict (shown or not): cleared.
    for (int quiet_run = 0; quiet_run < 2; quiet_run++) begin
      responses('{2});
      expect_one(ST_NO_MATCH, 0, 2, 1);
      responses('{1});
      start_run(1, 1'(quiet_run));
      tick(1);
      pulse_fail_clr();
      wait_idle();
      void'(check(!cw.fail, "fail_clr at the edge of an OK verdict"));
    end
    responses('{2});
    expect_one(ST_NO_MATCH, 0, 2, 1);
    // Held while idle for a long time; fail_clr while idle clears it; reset clears it.
    tick(50);
    void'(check(cw.fail, "fail held"));
    pulse_fail_clr();
    responses('{2});
    expect_one(ST_NO_MATCH, 0, 2, 1);
    // Only the strobe at start + 2 above met a verdict's edge.
    void'(check(
        fail_clr_lost_count == 1,
        $sformatf(
            "%0d fail_clr strobes at the edge of a non-OK verdict, expected 1", fail_clr_lost_count)
    ));
    do_reset(2);
    tick(2);
    void'(check(!cw.fail && !fail_out, "fail after reset"));
    // Random fail_clr strobes through random RUNs.
    machine_random();
    peers_random(.timeout_pm(10));
    for (int i = 0; i < 40; i++) begin
      tree_random_bad(0);
      cw.budget = SUM_W'(($urandom_range(0, 3) == 0) ? $urandom_range(0, 20) : BUDGET_MAX);
      start_run($urandom_range(1, 6), 1'($urandom));
      fork
        begin
          repeat ($urandom_range(
              0, 4
          )) begin
            tick($urandom_range(0, 20));
            cw.fail_clr = 1'b1;
            tick();
            cw.fail_clr = 1'b0;
          end
        end
      join_none
      wait_idle();
      tick(25);
    end
  endtask

  // No experiment starts while active_validated is low; when it falls during a RUN the repeats
  // are cancelled at the next boundary and the RUN ends (with its SUMMARY if quiet).
  task automatic t_unvalidated();
    tree_d1(0);
    peers_ready();
    cw.budget = SUM_W'(40);
    for (int quiet_run = 0; quiet_run < 2; quiet_run++) begin
      b_valid[0] = 1'b0;
      if (quiet_run) expect_summary(4, 0, 0, 3'd0, 0);
      else run(4, 0);
      b_valid[0] = 1'b1;
      // Falls while the second experiment waits for its response: two verdicts.
      for (int i = 0; i < 10; i++) plan_at(i, .lat(6), .yforce(i % 2 + 1));
      start_run(6, 1'(quiet_run));
      while (!(ms == MS_YW && exp_started_in_run() == 2)) tick();
      b_valid[0] = 1'b0;
      wait_idle();
      void'(check(verdicts_in_run() == 2, "flag fell during experiment 2: two experiments"));
      b_valid[0]  = 1'b1;
      // Falls while a verdict is held.
      vready_mode = 1;
      for (int i = 0; i < 10; i++) plan_at(i, .yforce(2));
      start_run(6, 1'(quiet_run));
      while (!(ms == MS_VRD && exp_started_in_run() == 1)) tick();
      b_valid[0] = 1'b0;
      tick(3);
      vready_mode = 2;
      wait_idle();
      void'(check(verdicts_in_run() == 1, "flag fell with a verdict held"));
      b_valid[0]  = 1'b1;
      // Falls in the cycle a repeat could start (after the verdict was taken).
      vready_mode = 1;
      start_run(6, 1'(quiet_run));
      while (!(ms == MS_VRD && exp_started_in_run() == 1)) tick();
      vready_mode = 2;
      tick();
      tick();
      if (ms != MS_GAP) fail("bench: not at the boundary");
      b_valid[0] = 1'b0;
      wait_idle();
      void'(check(verdicts_in_run() == 1, "flag fell at the boundary"));
      b_valid[0] = 1'b1;
    end
  endtask

  // Random RUNs (quiet or not) with upsets planted before RUNs and at boundaries, ABORTs and
  // fail_clr; the banks are rewritten and validated again after each RUN.
  task automatic t_random_upsets(input int runs);
    machine_random();
    for (int i = 0; i < runs; i++) begin
      int bk = int'(active_q);
      if (i % 25 == 0) machine_random();
      peers_random(.stall_pct($urandom_range(0, 50)), .max_stall($urandom_range(1, 6)),
                   .max_lat($urandom_range(1, 6)),
                   .timeout_pm(($urandom_range(0, 3) == 0) ? 20 : 0), .stray($urandom_range(0, 20)),
                   .vready($urandom_range(20, 100)));
      if ($urandom_range(0, 1)) tree_random(bk);
      else tree_random_bad(bk);
      cw.budget = SUM_W'(($urandom_range(0, 3) == 0) ? $urandom_range(0, 40) : BUDGET_MAX);
      if ($urandom_range(0, 2) == 0) random_upset(bk);
      if ($urandom_range(0, 2) == 0) begin
        hook_exp = exp_started + $urandom_range(2, 5);
        case (pick(
            3
        ))
          0: hook_upsets.push_back('{kind: UP_YALPHA, bk: bk, index: 0, resp: 0, which: -1});
          1:
          hook_upsets.push_back('{kind: UP_WEIGHT, bk: bk, index: $urandom_range(0, NSYM - 1),
                                resp: 0, which: -1});
          default:
          hook_upsets.push_back('{kind: UP_HEADER, bk: bk, index: $urandom_range(0, NODES - 1),
                                resp: 0, which: $urandom_range(-1, X_W + 1)});
        endcase
      end
      start_run($urandom_range(1, 6), 1'($urandom));
      if ($urandom_range(0, 5) == 0) begin
        tick($urandom_range(0, 40));
        if (busy_exp) pulse_abort();
      end
      if ($urandom_range(0, 5) == 0) pulse_fail_clr();
      wait_idle();
      hook_exp = -1;
      hook_upsets.delete();
      undo_upsets();
      if ($urandom_range(0, 9) == 0) begin
        request_swap();
        wait_idle();
      end
    end
    if (bank_err_count == 0) fail("no BANK_ERROR in the random upsets");
  endtask

  // timeout_pm: share of steps that time out, per mille (-1: mostly none, some runs 3 %).
  // quiet_pct: share of quiet RUNs.
  task automatic t_random(input int runs, input int timeout_pm, input int quiet_pct = 0);
    machine_random();
    tree_random(0);
    tree_random(1);
    for (int i = 0; i < runs; i++) begin
      int choice = $urandom_range(0, 99);
      if (i % 25 == 0) machine_random();
      peers_random(
          .stall_pct($urandom_range(0, 60)), .max_stall($urandom_range(1, 8)),
          .max_lat($urandom_range(1, 10)),
          .timeout_pm((timeout_pm >= 0) ? timeout_pm : ($urandom_range(0, 3) == 0) ? 30 : 0),
          .stray($urandom_range(0, 30)), .vready($urandom_range(20, 100)));
      p_idle_ready = $urandom_range(0, 100);
      if (choice < 20) cw.budget = SUM_W'($urandom_range(0, 60));
      else if (choice < 30) cw.budget = SUM_W'($urandom_range(0, BUDGET_MAX));
      else cw.budget = SUM_W'(BUDGET_MAX);
      if ($urandom_range(0, 2) == 0) tree_random(1 - int'(active_q));
      start_run($urandom_range(1, 6), 1'($urandom_range(0, 99) < quiet_pct));
      // Live budget: changes during the RUN apply to the next experiment only.
      fork
        begin
          int changes = pick(4);
          repeat (changes) begin
            tick($urandom_range(1, 30));
            if (busy_exp) cw.budget = SUM_W'($urandom_range(0, 80));
          end
        end
      join_none
      if ($urandom_range(0, 3) == 0) request_swap($urandom_range(0, 40));
      if ($urandom_range(0, 9) == 0) begin
        tick($urandom_range(0, 30));
        while (!(ms == MS_XW || ms == MS_YW || (ms == MS_VRD && !vs.ready)) && busy_exp) tick();
        if (busy_exp) pulse_abort();
      end
      if ($urandom_range(0, 29) == 0) begin
        tick($urandom_range(0, 100));
        do_reset($urandom_range(1, 3));
      end
      wait_idle();
      tick($urandom_range(0, 3));
    end
  endtask

  // ================================================================ 2.0 tests
  // A tree whose root and node 1 end in the branch kind under test on slot resp, built from the
  // parameters alone (any set): weights 1 except the symbol of node 1 (heavy), all responses
  // legal but resp_illegal. Kinds: 0 LEAF, 1 NONE, 2 CHILD used, 3 CHILD unused, 4 CHILD to
  // itself, 5 CHILD over budget, 6 CHILD at or above NODES (where a value can hold it).
  localparam int KINDS = 7;

  function automatic bit kind_storable(input int kind);
    if (kind == 6) return 2 ** VAL_W > NODES;
    return 1'b1;
  endfunction

  function automatic void tree_kind(input int bk, input int kind, input int resp, input bit sync,
                                    input int resp_illegal);
    int heavy = NSYM - 1;
    tree_clear(bk);
    for (int s = 0; s < NSYM; s++) b_weight[bk][s] = 1;
    b_weight[bk][heavy] = WMAX;
    b_yalpha[bk] = (2 ** NRESP - 1) & ~((resp_illegal >= 0) ? (1 << resp_illegal) : 0);
    for (int n = 0; n < 2; n++) begin
      node(bk, n, (n == 1) ? heavy : 0, sync);
      for (int r = 0; r < NRESP; r++) begin
        int br = sync ? 0 : r;
        int next = n + 1;
        if (sync && r != 0) continue;
        if (br != resp) begin
          // Other slots: a leaf, so that only slot resp decides the outcome.
          branch(bk, n, br, KIND_LEAF, (n + r) % (2 ** LABEL_W));
          continue;
        end
        case (kind)
          0: branch(bk, n, br, KIND_LEAF, (2 ** LABEL_W - 1) - n);
          1: branch(bk, n, br, KIND_NONE, 0);
          2, 5: branch(bk, n, br, KIND_CHILD, (next < NODES) ? next : n);
          3: branch(bk, n, br, KIND_CHILD, (next < NODES) ? next : n);
          4: branch(bk, n, br, KIND_CHILD, n);
          default: branch(bk, n, br, KIND_CHILD, NODES);
        endcase
      end
    end
    // Kind 3: node 1 unused (the root's CHILD names it). Kind 5: node 1 weighs WMAX over the
    // budget the test sets.
    if (kind == 3) unuse(bk, 1);
    if (NODES > 2 && kind == 2) begin
      node(bk, 2, 0);
      for (int r = 0; r < NRESP; r++) branch(bk, 2, r, KIND_LEAF, 3 % (2 ** LABEL_W));
    end
  endfunction

  // Every branch kind with the response in the first possible cycle (x taken in the entry
  // cycle, response in the next), at a plain and a sync node, for every response value, and an
  // illegal response; the monitor checks every verdict, its cycle (2L+3, 2L+4 with CHECK), the
  // candidate registers and the trace.
  task automatic t_first_cycle();
    peers_ready();
    for (int kind = 0; kind < KINDS; kind++) begin
      if (!kind_storable(kind)) begin
        $display("first_cycle: kind %0d cannot be stored (2^VAL_W = %0d, NODES = %0d)", kind,
                 2 ** VAL_W, NODES);
        continue;
      end
      for (int sync = 0; sync < 2; sync++)
      for (int resp = 0; resp < NRESP; resp++) begin
        int bk = int'(active_q);
        if (sync && resp != 0) continue;
        tree_kind(bk, kind, resp, sync, -1);
        cw.budget = SUM_W'((kind == 5) ? 2 : BUDGET_MAX);
        responses('{resp, resp, resp});
        run(1);
        // The same with the response outside the alphabet: ILLEGAL_Y whatever the slot holds.
        tree_kind(bk, kind, resp, sync, resp);
        responses('{resp, resp, resp});
        run(1);
      end
    end
    void'(check(fast_count > 0 && cand_checks > 0, "always-ready experiments checked"));
  endtask

  // Upsets of a bank entry after the entry cycle read it, landing in the response-accept cycle
  // (x taken in the entry cycle, response the next cycle): the candidate, the copies and the
  // walker's header keep the good values and the experiment ends as without the upset; the
  // next experiment finds the fault.
  task automatic at_accept_cycle(input int step);
    while (!(ms == MS_YW && step_index == step)) tick();
  endtask

  typedef struct {
    string what;
    upset_kind_t kind;
    int index;  // node, or symbol for a weight
    int resp;
    int which;
  } src_upset_t;

  task automatic t_cand_source();
    src_upset_t rows[$];
    int heavy = NSYM - 1;
    rows = '{
        '{"root slot 0 value bit", UP_SLOT, 0, 0, 0},
        '{"root slot 0 parity", UP_SLOT, 0, 0, -1},
        '{"node 1 header used bit", UP_HEADER, 1, 0, 0},
        '{"node 1 header sync bit", UP_HEADER, 1, 0, 1},
        '{"node 1 header parity", UP_HEADER, 1, 0, -1},
        '{"weight of node 1's symbol", UP_WEIGHT, heavy, 0, 0},
        '{"weight parity of symbol 0", UP_WEIGHT, 0, 0, -1},
        '{"alphabet bit 0", UP_YALPHA, 0, 0, 0},
        '{"alphabet parity", UP_YALPHA, 0, 0, -1}
    };
    peers_ready();
    foreach (rows[i]) begin
      for (int y_sel = 0; y_sel < NRESP && y_sel < 2; y_sel++) begin
        int bk = int'(active_q);
        // Root: slot 0 CHILD node 1 (used), slot 1 a leaf; node 1: every slot a leaf.
        tree_kind(bk, 2, 0, 1'b0, -1);
        cw.budget = SUM_W'(BUDGET_MAX);
        responses('{y_sel, 0, 0});
        start_run(1);
        at_accept_cycle(0);
        $display("cand_source: %s, response %0d", rows[i].what, y_sel);
        upset_midrun(rows[i].kind, bk, rows[i].index, rows[i].resp, rows[i].which);
        wait_idle();
        void'(check(
            held_verdict[29:27] != ST_BANK_ERROR || rows[i].kind == UP_SLOT && rows[i].index == 1,
            {
              rows[i].what, ": the experiment used the good copy"
            }
        ));
        // The next experiment reads the upset entry: BANK_ERROR if it uses it.
        responses('{y_sel, 0, 0});
        run(1);
        undo_upsets();
      end
    end
  endtask

  // Deposits into the candidate registers, in the response-accept cycle or earlier in the wait:
  // a selected candidate whose slot fields were hit ends in BANK_ERROR at the current node in
  // the accept cycle; one whose header fields were hit, when its child is entered or decided
  // on; a candidate that is not selected has no effect. Two candidates read the same entry: an
  // upset of that entry after the read reaches neither, a deposit into one leaves the other.
  task automatic t_cand_deposit();
    cand_field_t fields[$];
    fields = '{DC_KIND, DC_VALUE, DC_BR_PAR, DC_USED, DC_SYNC, DC_HDR_PAR};
    peers_ready();
    foreach (fields[f])
      for (int kind = 0; kind < 6; kind++)
        for (int pick_other = 0; pick_other < 2; pick_other++) begin
          int bk = int'(active_q);
          int y_dep = 0;
          int y_resp = (pick_other != 0 && NRESP > 1) ? 1 : 0;
          int bit_index = 0;
          if (fields[f] == DC_VALUE) bit_index = $urandom_range(0, VAL_W - 1);
          if (fields[f] == DC_KIND) bit_index = $urandom_range(0, 1);
          tree_kind(bk, kind, 0, 1'b0, -1);
          cw.budget = SUM_W'((kind == 5) ? 2 : BUDGET_MAX);
          responses('{y_resp, 0, 0});
          start_run(1);
          at_accept_cycle(0);
          $display("cand_deposit: field %s, slot kind %0d, candidate %0d, response %0d",
                   fields[f].name(), kind, y_dep, y_resp);
          deposit_cand(y_dep, fields[f], bit_index);
          wait_idle();
          b_valid[0] = 1'b1;  // the host rewrote and validated the bank
          b_valid[1] = 1'b1;
        end
    // Two candidates naming one node (root slots 0 and 1 -> node 1).
    if (NRESP > 1) begin
      for (int variant = 0; variant < 4; variant++) begin
        int bk = int'(active_q);
        tree_kind(bk, 2, 0, 1'b0, -1);
        branch(bk, 0, 1, KIND_CHILD, 1);
        cw.budget = SUM_W'(BUDGET_MAX);
        responses('{variant % 2, 1, 0});  // node 1: response 1 selects a leaf
        start_run(1);
        at_accept_cycle(0);
        if (variant < 2) upset_midrun(UP_HEADER, bk, 1, 0, -1);
        else deposit_cand(0, DC_HDR_PAR);
        wait_idle();
        void'(check(
            held_verdict[29:27] == ((variant == 2) ? ST_BANK_ERROR : ST_OK),
            $sformatf(
                "two candidates of one entry, variant %0d", variant)
        ));
        undo_upsets();
        b_valid[0] = 1'b1;
        b_valid[1] = 1'b1;
      end
    end
    // A deposit earlier in a long wait (x stalled, slow response), where the timeout allows it.
    if (TIMEOUT_CYC >= 8) begin
      int bk = int'(active_q);
      tree_kind(bk, 0, 0, 1'b0, -1);
      plan_at(0, .sx(2), .lat(4), .yforce(0));
      start_run(1);
      while (!(ms == MS_XW && step_index == 0)) tick();
      tick(1);
      deposit_cand(0, DC_BR_PAR);
      wait_idle();
      void'(check(held_verdict[29:27] == ST_BANK_ERROR, "deposit during the x wait"));
      b_valid[0] = 1'b1;
      b_valid[1] = 1'b1;
    end
    void'(check(deposit_count > 0, "deposits made"));
  endtask

  // Deposits into the latched weight and alphabet copies: BANK_ERROR at the node the experiment
  // is at, at the end of the cycle of the deposit, with the symbol counted when it was taken.
  task automatic t_copy_deposit();
    peers_ready();
    for (int item = -1; item < NSYM; item++)
      for (int where = 0; where < 4; where++) begin
        int bk = int'(active_q);
        int bit_index = (where % 2 == 0) ? -1 : 0;
        tree_kind(bk, 2, 0, 1'b0, -1);
        cw.budget = SUM_W'(BUDGET_MAX);
        case (where)
          0: begin  // the root's entry cycle, x taken in it
            responses('{0, 0});
            start_run(1);
            while (!(ms == MS_FIRST && ev == EV_X)) tick();
          end
          1: begin  // the root's x wait, x not taken
            if (TIMEOUT_CYC < 4) continue;
            plan_at(0, .sx(3), .yforce(0));
            start_run(1);
            while (!(ms == MS_XW)) tick();
          end
          2: begin  // waiting for the root's response, none in this cycle
            if (TIMEOUT_CYC < 4) continue;
            plan_at(0, .lat(3), .yforce(0));
            start_run(1);
            while (!(ms == MS_YW)) tick();
          end
          default: begin  // node 1's entry cycle
            responses('{0, 0});
            start_run(1);
            while (!(ms == MS_FIRST && ev == EV_X && step_index == 1)) tick();
          end
        endcase
        $display("copy_deposit: %s copy, %s bit, at %0d", (item < 0) ? "alphabet" : "weight",
                 (bit_index < 0) ? "parity" : "data", where);
        // A data bit of the current symbol's weight would change the sum applied: parity only.
        if (item >= 0 && item == ex_x[step_index]) bit_index = -1;
        deposit_copy(item, bit_index);
        wait_idle();
        void'(check(held_verdict[29:27] == ST_BANK_ERROR, "copy upset: BANK_ERROR"));
        void'(check(b_valid[bk] == 1'b0, "copy upset: the bank's flag cleared"));
        b_valid[bk] = 1'b1;
      end
  endtask

  // Every ending, each with the exact cycle of its verdict (checked by the monitor), always-ready
  // peers and a slow res side, and the 1.0 cycle figures: 2L+3 for an entered node, 2L+4 with
  // CHECK, a repeat gap of 2, and 3 with a swap pending at the boundary.
  task automatic t_endings();
    for (int slow = 0; slow < 2; slow++) begin
      int bk;
      peers_ready();
      if (slow) begin
        vready_mode = 0;
        p_vready = 30;
      end
      bk = int'(active_q);
      // OK, NO_MATCH by NONE, by a CHILD out of range, by an unused child (CHECK), ILLEGAL_Y.
      for (int kind = 0; kind < 5; kind++) begin
        tree_kind(bk, kind, 0, 1'b0, -1);
        cw.budget = SUM_W'(BUDGET_MAX);
        responses('{0, 0, 0});
        run(1);
      end
      tree_kind(bk, 0, 0, 1'b0, 0);
      responses('{0});
      run(1);
      // TIMEOUT waiting for x and for y.
      tree_kind(bk, 0, 0, 1'b0, -1);
      plan_at(0, .sx(TIMEOUT_CYC + 1));
      run(1);
      plan_at(0, .mute(1));
      run(1);
      // BUDGET at the root and at a child.
      cw.budget = SUM_W'(0);
      run(1);
      tree_kind(bk, 5, 0, 1'b0, -1);
      cw.budget = SUM_W'(2);
      responses('{0});
      run(1);
      cw.budget = SUM_W'(BUDGET_MAX);
      // BANK_ERROR in the entry cycle (x taken and not), in CHECK, from a copy, from a candidate.
      tree_kind(bk, 2, 0, 1'b0, -1);
      upset(UP_SLOT, bk, 0, 0, -1);
      responses('{0});
      run(1);
      undo_upsets();
      if (TIMEOUT_CYC >= 3) begin
        upset(UP_HEADER, bk, 0, 0, -1);
        plan_at(0, .sx(1), .yforce(0));
        run(1);
        undo_upsets();
      end
      tree_kind(bk, 3, 0, 1'b0, -1);
      upset(UP_HEADER, bk, 1, 0, 1);
      responses('{0});
      run(1);
      undo_upsets();
      tree_kind(bk, 2, 0, 1'b0, -1);
      responses('{0, 0});
      start_run(1);
      while (!(ms == MS_FIRST && ev == EV_X)) tick();
      deposit_copy(-1, -1);
      wait_idle();
      b_valid[bk] = 1'b1;
      responses('{0, 0});
      start_run(1);
      at_accept_cycle(0);
      deposit_cand(0, DC_BR_PAR);
      wait_idle();
      b_valid[bk] = 1'b1;
    end
    // Repeat gap with a swap pending at the boundary: 3 cycles (a RUN of 2 or more).
    if (2 ** RUN_W - 1 < 3) begin
      $display("endings: RUN_W = %0d, no RUN of 3 for the repeat gaps", RUN_W);
      return;
    end
    peers_ready();
    tree_kind(int'(active_q), 0, 0, 1'b0, -1);
    tree_kind(1 - int'(active_q), 0, 0, 1'b0, -1);
    gap_cycles.delete();
    for (int i = 0; i < 4; i++) plan_at(i, .yforce(0));
    start_run(2);
    while (!(ms == MS_FIRST && ev == EV_V)) tick();
    request_swap();
    wait_idle();
    void'(check(
        gap_cycles.size() == 1 && gap_cycles[0] == 3,
        $sformatf(
            "repeat gap with a swap pending: %0d cycles, expected 3",
            (gap_cycles.size() > 0) ? gap_cycles[0] : -1)
    ));
    gap_cycles.delete();
    run(3);
    foreach (gap_cycles[i]) void'(check(gap_cycles[i] == 2, "repeat gap of 2 cycles"));
  endtask

  // Back-pressure on the verdict stream: verdicts and SUMMARY words held for many cycles, loud
  // and quiet RUNs; the next repeat starts only after the word is taken.
  task automatic t_backpressure();
    machine_random();
    for (int i = 0; i < 30; i++) begin
      tree_random(int'(active_q));
      peers_random(.stray(10), .vready(5 + 10 * (i % 3)));
      cw.budget = SUM_W'(BUDGET_MAX);
      run($urandom_range(1, (2 ** RUN_W - 1 < 4) ? 2 ** RUN_W - 1 : 4), -1, 1'(i % 2));
    end
    vready_mode = 1;
    peers_ready();
    tree_kind(int'(active_q), 1, 0, 1'b0, -1);
    responses('{0});
    start_run(1);
    tick(60);
    vready_mode = 2;
    wait_idle();
    void'(check(held_verdict[29:27] == ST_NO_MATCH, "verdict held under back-pressure"));
  endtask

  // The bench as period_tmr: arm (RUN with the periodic bit), active from the next cycle,
  // period starts while run_idle, the check's end by active falling, ABORT between periods.
  task automatic per_arm(input int count);
    wait_idle();
    cw.run_start = 1'b1;
    cw.run_periodic = 1'b1;
    cw.run_count = RUN_W'(count);
    cw.run_quiet = 1'b0;
    tick();
    cw.run_start = 1'b0;
    cw.run_periodic = 1'b0;
    wp.active = 1'b1;
    wp.count = RUN_W'(count);
  endtask

  task automatic per_start_run();
    int waited = 0;
    while (!(ms == MS_IDLE && wp.run_idle)) begin
      tick();
      waited++;
      if (waited > 100000) fatal_error("period start: walker never run_idle");
    end
    wp.start = 1'b1;
    tick();
    wp.start = 1'b0;
  endtask

  task automatic per_wait_run_end();
    int ends = run_end_count;
    while (run_end_count == ends) tick();
  endtask

  task automatic t_periodic();
    int words_before;
    int count = (2 ** RUN_W - 1 < 3) ? 2 ** RUN_W - 1 : 3;
    periodic_test = 1'b1;
    peers_ready();
    // Response 0 ends OK, response NRESP-1 selects NONE (NO_MATCH).
    tree_kind(int'(active_q), 1, NRESP - 1, 1'b0, -1);
    cw.budget = SUM_W'(BUDGET_MAX);
    // Period 1 (the arm) and 2, all OK, not the last: no word at all.
    for (int i = 0; i < 2 * count; i++) plan_at(i, .yforce(0));
    words_before = verdicts;
    per_arm(count);
    per_wait_run_end();
    per_start_run();
    per_wait_run_end();
    void'(check(summaries == 0, "periodic all-OK RUNs send no word"));
    void'(check(busy && cw.busy, "busy while the periodic check is active"));
    // Period 3: the first experiment fails (NONE): its verdict and a SUMMARY.
    plan_at(0, .yforce(NRESP - 1));
    for (int i = 1; i < count; i++) plan_at(i, .yforce(0));
    per_start_run();
    per_wait_run_end();
    void'(check(summaries == 1, "a failing period sends its SUMMARY"));
    // Period 4: all OK, the check ends during it (active falls): the last RUN sends a SUMMARY.
    for (int i = 0; i < count; i++) plan_at(i, .lat(3), .yforce(0));
    per_start_run();
    tick(2);
    wp.active = 1'b0;
    per_wait_run_end();
    void'(check(summaries == 2, "the last periodic RUN sends its SUMMARY"));
    wait_idle();
    tick(4);
    void'(check(!busy, "busy falls after the check's last word"));
    // ABORT between periods: the all-zero SUMMARY, taken at once, and with back-pressure.
    for (int slow = 0; slow < 2; slow++) begin
      for (int i = 0; i < count; i++) plan_at(i, .yforce(0));
      per_arm(count);
      per_wait_run_end();
      tick(3);
      if (slow) vready_mode = 1;
      cw.run_abort = 1'b1;
      tick();
      cw.run_abort = 1'b0;
      wp.active = 1'b0;
      tick(5);
      vready_mode = 2;
      wait_idle();
      void'(check(held_summary == make_summary(0, 0, 0, 0), "all-zero SUMMARY on ABORT"));
    end
    // ABORT during a periodic RUN of several experiments: it ends after the running one, cut.
    if (count > 1) begin
      for (int i = 0; i < count; i++) plan_at(i, .lat(3), .yforce(0));
      per_arm(count);
      tick(2);
      cw.run_abort = 1'b1;
      wp.active = 1'b0;
      tick();
      cw.run_abort = 1'b0;
      wait_idle();
      void'(check(held_summary == make_summary(1, 0, 0, 0), "ABORT in a periodic RUN: SUMMARY"));
    end
    // The bank loses its validation during a periodic RUN: cancelled, SUMMARY, run_cut.
    if (count > 1) begin
      for (int i = 0; i < count; i++) plan_at(i, .lat(3), .yforce(0));
      per_arm(count);
      tick(2);
      b_valid[int'(active_q)] = 1'b0;
      per_wait_run_end();
      wp.active = 1'b0;
      b_valid[int'(active_q)] = 1'b1;
      wait_idle();
    end
    periodic_test = 1'b0;
    void'(check(run_end_count > 0, "run_end seen"));
  endtask

  // ================================================================ main
  initial begin
    string name;
    int runs;
    int timeout_pm;
    int quiet_pct;
    cycle = 0;
    ref_idx = 0;
    tgt_idx = 0;
    hook_exp = -1;
    busy_dc_until = -1;
    cr.rst_n = 1'b0;
    cw.run_start = 1'b0;
    cw.run_count = '0;
    cw.run_quiet = 1'b0;
    cw.run_abort = 1'b0;
    cw.fail_clr = 1'b0;
    cw.budget = SUM_W'(BUDGET_MAX);
    swap_req = 1'b0;
    active_q = 1'b0;
    vs.ready = 1'b0;
    wp.active = 1'b0;
    wp.start = 1'b0;
    wp.count = '0;
    cw.run_periodic = 1'b0;
    periodic_test = 1'b0;
    active_seen = 1'b0;
    per_dc_until = -1;
    cap_step = -1;
    copy_end_req = 1'b0;
    plan_random = 1'b0;
    dir_jitter = 1'b0;
    p_stray = 0;
    p_idle_ready = 50;
    p_vready = 100;
    vready_mode = 2;
    tree_d1(0);
    tree_d2(1);
    machine_random();
    tgt_state = 0;
    if (!$value$plusargs("test=%s", name)) name = "random";
    if (!$value$plusargs("runs=%d", runs)) runs = 300;
    if (!$value$plusargs("timeout_pm=%d", timeout_pm)) timeout_pm = -1;
    if (!$value$plusargs("quiet_pct=%d", quiet_pct)) quiet_pct = 0;
    trace = $test$plusargs("trace");
    test_start(name);
    tick(3);
    cr.rst_n   = 1'b1;
    b_valid[0] = 1'b1;
    b_valid[1] = 1'b1;
    tick(5);
    case (name)
      "outcomes": t_outcomes();
      "child_range": t_child_range();
      "timeout": t_timeout();
      "stray": t_stray();
      "latency": t_latency();
      "repeat": t_repeat();
      "abort": t_abort();
      "swap": t_swap();
      "reset": t_reset();
      "start_with_swap": t_start_with_swap();
      "bad_tree": t_bad_tree();
      "bank_error": t_bank_error();
      "check": t_check();
      "quiet": t_quiet();
      "quiet_255": t_quiet_255();
      "quiet_abort": t_quiet_abort();
      "abort_boundary": t_abort_boundary();
      "fail": t_fail();
      "unvalidated": t_unvalidated();
      "upset_midrun": t_upset_midrun();
      "random_upsets": t_random_upsets(runs);
      "random": t_random(runs, timeout_pm, quiet_pct);
      "first_cycle": t_first_cycle();
      "cand_source": t_cand_source();
      "cand_deposit": t_cand_deposit();
      "copy_deposit": t_copy_deposit();
      "endings": t_endings();
      "backpressure": t_backpressure();
      "periodic": t_periodic();
      default: fatal_error($sformatf("unknown test %s", name));
    endcase
    wait_idle();
    tick(5);
    void'(check(verdicts > 0, "no verdict checked"));
    $display("walker %s: %0d experiments, %0d verdicts, %0d SUMMARY words, %0d swaps, %0d resets",
             name, exp_started, verdicts, summaries, swap_count, reset_count);
    $display(
        "  status OK %0d NO_MATCH %0d ILLEGAL_Y %0d TIMEOUT %0d BUDGET %0d BANK_ERROR %0d; longest %0d steps",
        status_seen[0], status_seen[1], status_seen[2], status_seen[3], status_seen[4],
        status_seen[6], max_steps_seen);
    $display(
        "  strays: idle %0d, boundary %0d, x wait %0d, x-take %0d, verdict %0d, CHECK %0d, SUMMARY %0d, after error %0d",
        stray_by_kind[0], stray_by_kind[1], stray_by_kind[2], stray_by_kind[3], stray_by_kind[4],
        stray_by_kind[5], stray_by_kind[6], stray_by_kind[7]);
    $display("  upsets %0d, BANK_ERROR %0d, fail rises %0d, SUMMARY at most %0d cycles late",
             upset_count, bank_err_count, fail_rise_count, worst_sum_wait);
    $display("  candidate checks %0d, deposits %0d, trace steps %0d, trace ends %0d, run_end %0d",
             cand_checks, deposit_count, trace_steps_seen, trace_ends_seen, run_end_count);
    if (fast_count > 0)
      $display(
          "  always-ready experiments %0d: verdict at start + 2L + %0d / %0d (CHECK) at worst",
          fast_count,
          worst_excess[0],
          worst_excess[1]
      );
    test_finish();
  end
endmodule

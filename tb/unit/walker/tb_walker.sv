// tb_walker: unit bench of the walker. A tree_bank model holds two trees, a table-driven Mealy
// target answers on x/y with planned stalls and latencies, a cmd_rx-side driver sends RUN, ABORT,
// budget and swaps, a sink takes verdicts with random ready. A reference walker written from
// doc/spec.rst ("walker", "Timeout", "Timing") predicts every verdict and every cycle of it.
module tb_walker;
  import twig_seq_pkg::*;

  localparam int X_W = 2;
  localparam int Y_W = 2;
  localparam int NODES = 32;
  localparam int W_W = 4;
  localparam int LABEL_W = 5;
  localparam int RUN_W = 8;
  localparam int TIMEOUT_CYC = 256;
  localparam int NODE_W = $clog2(NODES);
  localparam int VAL_W = (NODE_W > LABEL_W) ? NODE_W : LABEL_W;
  localparam int SUM_W = $clog2(NODES * (2 ** W_W - 1) + 1);
  localparam int NRESP = 2 ** Y_W;
  localparam int NSYM = 2 ** X_W;
  localparam int WMAX = 2 ** W_W - 1;
  localparam int BUDGET_MAX = 2 ** SUM_W - 1;
  localparam int MSTATES = 6;
  localparam int STRAY_MAX = 255;
  // Every experiment reaches its verdict within this many cycles (doc/spec.rst, "Invariants").
  localparam int VERDICT_BOUND = NODES * (TIMEOUT_CYC + 2);
  localparam int WATCHDOG_CYC = 5_000_000;

  logic clk;
  logic rst_n;
  logic x_valid;
  logic x_ready;
  logic [X_W-1:0] x_data;
  logic y_valid;
  logic y_ready;
  logic [Y_W-1:0] y_data;
  logic busy;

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
      .ctl(cw.walker),
      .bank(wb.walker),
      .verdict(vs.src)
  );

  // ================================================================ tree_bank model
  int b_used[2][NODES];
  int b_sym[2][NODES];
  int b_sync[2][NODES];
  int b_kind[2][NODES][NRESP];
  int b_value[2][NODES][NRESP];
  int b_weight[2][NSYM];
  int b_yalpha[2];
  logic active_q;  // the active pointer
  logic swap_req;  // held by the cmd_rx-side driver until the flip
  int swap_count;
  int swap_cycle;  // cycle of the last flip edge

  // Unused nodes read as noise that changes every cycle: nothing may depend on them.
  logic [X_W-1:0] noise_sym;
  logic noise_sync;
  logic [NRESP-1:0][1:0] noise_kind;
  logic [NRESP-1:0][VAL_W-1:0] noise_value;

  always_comb begin
    int bank;
    int node;
    bank = int'(wb.rd_bank);
    node = int'(wb.rd_node);
    wb.rd_used = 1'(b_used[bank][node]);
    for (int s = 0; s < NSYM; s++) wb.rd_weight[s] = W_W'(b_weight[bank][s]);
    wb.rd_yalpha = NRESP'(b_yalpha[bank]);
    if (b_used[bank][node] != 0) begin
      wb.rd_sym  = X_W'(b_sym[bank][node]);
      wb.rd_sync = 1'(b_sync[bank][node]);
      for (int r = 0; r < NRESP; r++) begin
        wb.rd_kind[r] = 2'(b_kind[bank][node][r]);
        wb.rd_value[r] = (b_kind[bank][node][r] == int'(KIND_NONE)) ? noise_value[r] :
            VAL_W'(b_value[bank][node][r]);
      end
    end else begin
      wb.rd_sym   = noise_sym;
      wb.rd_sync  = noise_sync;
      wb.rd_kind  = noise_kind;
      wb.rd_value = noise_value;
    end
  end
  assign wb.active_bank  = active_q;
  assign wb.swap_pending = swap_req;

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
        2: plan.lat = TIMEOUT_CYC - plan.sx + $urandom_range(0, 1);  // late: t = T+1 or T+2
        default: begin  // x taken at t = T: the response cannot be in time
          plan.sx  = TIMEOUT_CYC - 1;
          plan.lat = 1;
        end
      endcase
    end else if ($urandom_range(0, 999) < pr_boundary_permille) begin
      plan.lat = TIMEOUT_CYC - plan.sx - 1;  // accepted at t = T: in time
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
  int ex_nx;
  int ex_steps;  // symbols applied
  logic [31:0] ex_word;
  bit ex_fast;  // every step always-ready with latency 1
  int ex_status;

  // One experiment on bank bk from node 0, with the budget and target state at its start,
  // consuming plans from idx on. Returns the next plan index.
  function automatic int ref_predict(input int bk, input int budget, input int mstate,
                                     input int idx);
    int node = 0;
    int sum = 0;
    int steps = 0;
    int status = -1;
    int leaf = 0;
    ex_nx   = 0;
    ex_fast = 1'b1;
    // The walker does not rely on VALIDATE: an unused root ends the experiment with NO_MATCH
    // at node 0, before any symbol or budget check (an unused node's entry has no meaning).
    if (b_used[bk][0] == 0) begin
      status = int'(ST_NO_MATCH);
      leaf   = 0;
    end
    while (status < 0) begin
      int sym;
      int weight;
      int resp;
      int br;
      plan_t plan;
      sym = b_sym[bk][node];
      weight = b_weight[bk][sym];
      if (sum + weight > budget) begin
        status = int'(ST_BUDGET);
        leaf   = node;
        break;
      end
      plan = get_plan(idx);
      idx++;
      ex_x[ex_nx] = sym;
      ex_nx++;
      if (plan.sx != 0 || plan.lat != 1 || plan.mute) ex_fast = 1'b0;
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
      if (b_yalpha[bk][resp] == 0) begin
        status = int'(ST_ILLEGAL_Y);
        leaf   = node;
        break;
      end
      br = (b_sync[bk][node] != 0) ? 0 : resp;
      case (b_kind[bk][node][br])
        int'(KIND_CHILD): begin
          int child = b_value[bk][node][br];
          // A child at or above NODES, unused, or not above the current node: NO_MATCH here,
          // before the child's budget check, so node indices rise along every path.
          if (child >= NODES || b_used[bk][child] == 0 || child <= node) begin
            status = int'(ST_NO_MATCH);
            leaf   = node;
          end else node = child;
        end
        int'(KIND_LEAF): begin
          status = int'(ST_OK);
          leaf   = b_value[bk][node][br];
        end
        default: begin
          status = int'(ST_NO_MATCH);
          leaf   = node;
        end
      endcase
    end
    ex_status = status;
    ex_steps  = steps;
    ex_word   = make_verdict(3'(status), 8'(leaf), 13'(sum), 6'(steps));
    return idx;
  endfunction

  // ================================================================ clock, monitor, target
  typedef enum int {
    MS_IDLE,   // no RUN
    MS_GAP,    // between two experiments of a RUN
    MS_FIRST,  // this cycle must show the expected event (x of the next step, or the verdict)
    MS_XW,     // x valid, not yet taken
    MS_YW,     // x taken, waiting for the response
    MS_VRD     // verdict valid, not yet taken
  } mon_state_t;

  localparam bit EV_X = 1'b0;
  localparam bit EV_V = 1'b1;

  mon_state_t ms;
  bit ev;
  int step_index;  // step of the current experiment
  int wait_count;  // the specification's timeout count t
  int rep;  // experiments of the RUN not yet started
  bit busy_exp;
  int start_cycle;
  int verdict_first_cycle;
  bit verdict_seen;
  logic [31:0] held_verdict;
  int ref_idx;  // next plan index of the reference
  int tgt_idx;  // next plan index of the target
  int cycle;
  int fail_count;
  int exp_started;
  int verdicts;
  int status_seen[6];
  int worst_fast_excess;  // verdict cycle - start - 2L over always-ready experiments
  int fast_count;
  int max_steps_seen;
  int stray_exp;
  int y_total;
  int y_resp_count;
  int stray_by_kind[6];  // idle, gap, x wait, x-take cycle, verdict, after reset
  int quiet_cycles;
  int reset_count;
  int verdict_bank[$];  // bank of each verdict, for the swap tests
  int run_first_exp;  // experiments and verdicts before the current RUN
  int run_first_verdict;
  bit dir_jitter;  // directed response plans get random x stalls and latencies
  int flips_in_experiment;

  // Target state (the drv_* registers are what the DUT sees in the next cycle).
  bit tg_active;
  int tg_xwait;
  plan_t tg_plan;
  int tg_win_lo;
  int tg_win_hi;
  int tg_resp_cycle;
  int tg_resp_y;
  int tg_resp_kind;  // 1 in-time response, 2 late response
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

  assign y_valid = drv_y_valid;
  assign y_data  = drv_y_data;
  assign x_ready = x_valid ? (drv_xwait >= drv_sx) : drv_idle_ready;

  // A uniform draw from 0..highest.
  function automatic int pick(input int highest);
    return $urandom_range(0, highest);
  endfunction

  function automatic void fail(input string msg);
    $error("[cycle %0d] %s", cycle, msg);
    fail_count++;
    if (fail_count >= 10) $fatal(1, "too many failures");
  endfunction

  function automatic string vstr(input logic [31:0] word);
    verdict_word_t verdict;
    verdict = word;
    return $sformatf(
        "{status %0d leaf %0d sum %0d steps %0d}",
        verdict.status,
        verdict.leaf,
        verdict.weight_sum,
        verdict.steps
    );
  endfunction

  function automatic void start_experiment();
    ref_idx = ref_predict(int'(active_q), int'(cw.budget), tgt_state, ref_idx);
    start_cycle = cycle;
    rep--;
    step_index = 0;
    ev = (ex_nx > 0) ? EV_X : EV_V;
    ms = MS_FIRST;
    verdict_seen = 1'b0;
    exp_started++;
    flips_in_experiment = swap_count;
  endfunction

  function automatic void step_x();
    if (x_ready) begin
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

  function automatic void step_verdict();
    if (!verdict_seen) begin
      int excess;
      verdict_seen = 1'b1;
      verdict_first_cycle = cycle;
      held_verdict = vs.data;
      if (vs.data !== ex_word)
        fail($sformatf(
             "verdict %s (%h), expected %s (%h)", vstr(vs.data), vs.data, vstr(ex_word), ex_word));
      status_seen[ex_status]++;
      if (ex_steps > max_steps_seen) max_steps_seen = ex_steps;
      excess = cycle - start_cycle - 2 * ex_steps;
      if (ex_fast) begin
        fast_count++;
        if (excess > worst_fast_excess) worst_fast_excess = excess;
        if (excess != 1)
          fail($sformatf(
               "always-ready experiment of %0d steps: verdict %0d cycles after start",
               ex_steps,
               cycle - start_cycle
               ));
      end
    end else if (vs.data !== held_verdict) fail("verdict data changed while not taken");
    if (vs.ready) begin
      verdicts++;
      verdict_bank.push_back(int'(active_q));
      if (swap_count != flips_in_experiment) fail("pointer flipped during an experiment");
      if (rep > 0) ms = MS_GAP;
      else begin
        ms = MS_IDLE;
        busy_exp = 1'b0;
      end
    end else ms = MS_VRD;
  endfunction

  // Checks of one cycle and the reference state for the next, from the values before the edge.
  function automatic void monitor_cycle();
    bit resp_now;
    bit stray_now;
    bit in_exp;
    resp_now = drv_y_valid && (drv_y_kind == 1);
    stray_now = drv_y_valid && (drv_y_kind != 1);
    in_exp = (ms == MS_FIRST) || (ms == MS_XW) || (ms == MS_YW) || (ms == MS_VRD);

    // Levels that hold in every cycle.
    if (y_ready !== 1'b1) fail("y_ready low out of reset");
    if ($isunknown({x_valid, vs.valid, busy, cw.busy, wb.walker_idle}))
      fail("control output unknown");
    if (wb.rd_bank !== active_q)
      fail($sformatf("rd_bank %b differs from the active bank %b", wb.rd_bank, active_q));
    if (busy !== busy_exp || cw.busy !== busy_exp)
      fail($sformatf("busy %b / ctl.busy %b, expected %b", busy, cw.busy, busy_exp));
    if (in_exp && wb.walker_idle) fail("walker_idle high during an experiment");
    if (ms == MS_IDLE && !cw.run_start && !wb.walker_idle) fail("walker_idle low while idle");
    if (ms == MS_GAP && swap_req && !wb.walker_idle)
      fail("walker_idle low at an experiment boundary with a swap pending");
    if (in_exp || ms == MS_GAP) begin
      if (int'(cw.repeats_left) != rep)
        fail($sformatf("repeats_left %0d, expected %0d", cw.repeats_left, rep));
    end else if (cw.repeats_left != 0)
      fail($sformatf("repeats_left %0d while idle", cw.repeats_left));
    if (ms == MS_IDLE && cw.state != WS_IDLE) fail($sformatf("ctl.state %0d idle", cw.state));
    if ((ms == MS_XW || ms == MS_YW || (ms == MS_FIRST && ev == EV_X)) && cw.state != WS_RUNNING)
      fail($sformatf("ctl.state %0d while running", cw.state));
    if ((ms == MS_VRD || (ms == MS_FIRST && ev == EV_V)) && cw.state != WS_VERDICT)
      fail($sformatf("ctl.state %0d while holding a verdict", cw.state));
    if (x_valid && vs.valid) fail("x_valid and verdict valid together");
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
        MS_VRD: stray_by_kind[4]++;
        default: fail("bench: stray response injected while the walker waits for one");
      endcase
    end
    quiet_cycles = drv_y_valid ? 0 : quiet_cycles + 1;
    if (quiet_cycles >= 3 && int'(cw.stray_count) != stray_exp)
      fail($sformatf("stray_count %0d, expected %0d", cw.stray_count, stray_exp));

    if (in_exp && ms != MS_VRD && cycle - start_cycle > VERDICT_BOUND)
      $fatal(1, "no verdict %0d cycles after the start", cycle - start_cycle);

    // ABORT cancels the repeats not yet started. At a boundary where a pending swap keeps
    // the next experiment from starting, it ends the RUN there.
    if (cw.run_abort && in_exp) rep = 0;
    if (cw.run_abort && ms == MS_GAP) begin
      if (!swap_req) fail("bench: abort in the cycle a repeat may start");
      rep = 0;
    end

    case (ms)
      MS_IDLE: begin
        if (x_valid || vs.valid) fail("x_valid or verdict valid while idle");
        if (cw.run_start) begin
          rep = int'(cw.run_count);
          if (cw.run_abort) fail("bench: abort with run_start");
          busy_exp = 1'b1;
          run_first_exp = exp_started;
          run_first_verdict = verdicts;
          // No experiment starts in a cycle with swap_pending high: the RUN is taken and its
          // first experiment starts after the swap, as a repeat would.
          if (swap_req) ms = MS_GAP;
          else start_experiment();
        end
      end
      MS_GAP: begin
        if (x_valid || vs.valid) fail("x_valid or verdict valid between experiments");
        if (rep == 0) begin
          ms = MS_IDLE;
          busy_exp = 1'b0;
        end else if (!swap_req) start_experiment();
      end
      MS_FIRST: begin
        if (ev == EV_X) begin
          if (!x_valid || vs.valid)
            fail($sformatf("step %0d: x_valid expected in this cycle", step_index));
          else if (int'(x_data) != ex_x[step_index])
            fail($sformatf(
                 "step %0d: x_data %0d, expected %0d", step_index, x_data, ex_x[step_index]));
          wait_count = 1;
          step_x();
        end else begin
          if (!vs.valid || x_valid) fail("verdict expected in this cycle (x_valid low)");
          else step_verdict();
        end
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
          step_index++;
          ev = (step_index < ex_nx) ? EV_X : EV_V;
          ms = MS_FIRST;
        end else if (wait_count == TIMEOUT_CYC) begin
          ev = EV_V;
          ms = MS_FIRST;
        end
      end
      MS_VRD: begin
        if (!vs.valid || x_valid) fail("verdict valid fell before it was taken");
        else step_verdict();
      end
      default: fail("monitor state");
    endcase
  endfunction

  // The target: takes x when its plan says so, answers from its table, injects strays.
  function automatic void target_cycle();
    int next_cycle_no;
    bit take;
    plan_t next_plan;
    next_cycle_no = cycle + 1;
    take = 1'b0;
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
        take = 1'b1;
        t_take = tg_xwait + 1;
        resp = (tg_plan.yforce >= 0) ? tg_plan.yforce : m_out[tgt_state][x_data];
        tgt_state = m_next[tgt_state][x_data];
        tg_win_lo = cycle + 1;
        if (!tg_plan.mute) begin
          tg_resp_cycle = cycle + tg_plan.lat;
          tg_resp_y = resp;
          tg_resp_kind = (t_take + tg_plan.lat <= TIMEOUT_CYC) ? 1 : 2;
        end
        tg_win_hi = (t_take + tg_plan.lat <= TIMEOUT_CYC && !tg_plan.mute) ?
            cycle + tg_plan.lat : cycle + (TIMEOUT_CYC - t_take);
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
      tg_active = 1'b0;  // withdrawn at the timeout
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

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYC) $fatal(1, "watchdog: %0d cycles", cycle);
    if (!rst_n) begin
      ms = MS_IDLE;
      rep = 0;
      busy_exp = 1'b0;
      stray_exp = 0;
      quiet_cycles = 0;
      ref_idx = ref_idx + 1000;
      tgt_idx = ref_idx;
      target_reset();
      active_q <= 1'b0;
      swap_req <= 1'b0;
      reset_count++;
    end else begin
      monitor_cycle();
      target_cycle();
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
    noise_sym   <= X_W'($urandom);
    noise_sync  <= 1'($urandom);
    noise_kind  <= (2 * NRESP)'($urandom);
    noise_value <= (VAL_W * NRESP)'($urandom);
  end

  // ================================================================ trees and machines
  function automatic void tree_clear(input int bk);
    for (int n = 0; n < NODES; n++) begin
      b_used[bk][n] = 0;
      b_sym[bk][n]  = 0;
      b_sync[bk][n] = 0;
      for (int r = 0; r < NRESP; r++) begin
        b_kind[bk][n][r]  = int'(KIND_NONE);
        b_value[bk][n][r] = 0;
      end
    end
    for (int s = 0; s < NSYM; s++) b_weight[bk][s] = 0;
    b_yalpha[bk] = 0;
  endfunction

  function automatic void node(input int bk, input int index, input int sym, input int sync = 0);
    b_used[bk][index] = 1;
    b_sym[bk][index]  = sym;
    b_sync[bk][index] = sync;
    for (int r = 0; r < NRESP; r++) b_kind[bk][index][r] = int'(KIND_NONE);
  endfunction

  function automatic void branch(input int bk, input int index, input int resp,
                                 input logic [1:0] kind, input int value);
    b_kind[bk][index][resp]  = int'(kind);
    b_value[bk][index][resp] = value;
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
    tree_clear(bk);
    for (int s = 0; s < NSYM; s++)
    if ($urandom_range(0, 3) != 0) begin
      b_weight[bk][s] = $urandom_range(1, WMAX);
      syms.push_back(s);
    end
    if (syms.size() == 0) begin
      b_weight[bk][2] = $urandom_range(1, WMAX);
      syms.push_back(2);
    end
    b_yalpha[bk] = ($urandom_range(0, 2) == 0) ? $urandom_range(1, 2 ** NRESP - 1) : 2 ** NRESP - 1;
    b_used[bk][0] = 1;
    for (int n = 0; n < NODES; n++) begin
      if (b_used[bk][n] == 0) continue;
      node(bk, n, syms[$urandom_range(0, syms.size()-1)], ($urandom_range(0, 4) == 0));
      for (int r = 0; r < NRESP; r++) begin
        int choice = $urandom_range(0, 9);
        if (choice < 6 && n < NODES - 1) begin
          int child = $urandom_range(n + 1, (n + 4 < NODES - 1) ? n + 4 : NODES - 1);
          b_used[bk][child] = 1;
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
    if ($urandom_range(0, 9) == 0) b_used[bk][0] = 0;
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
    repeat (cycles) @(negedge clk);
  endtask

  task automatic wait_idle(input int limit = 200000);
    int waited = 0;
    while (ms != MS_IDLE || busy_exp || swap_req) begin
      tick();
      waited++;
      if (waited > limit) $fatal(1, "RUN did not end in %0d cycles", limit);
    end
  endtask

  // Sends run_start for one cycle at the next idle point.
  task automatic start_run(input int count);
    wait_idle();
    cw.run_start = 1'b1;
    cw.run_count = RUN_W'(count);
    tick();
    cw.run_start = 1'b0;
    cw.run_count = RUN_W'($urandom);
  endtask

  // One RUN to its end; checks the number of verdicts.
  task automatic run(input int count, input int expected_verdicts = -1);
    int verdicts_at_start = verdicts;
    start_run(count);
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

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    cw.run_start = 1'b0;
    cw.run_abort = 1'b0;
    swap_req = 1'b0;
    tick(cycles);
    rst_n = 1'b1;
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

  // ================================================================ tests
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
      cw.budget = SUM_W'(40);
      responses('{1});
      expect_one(ST_OK, 5, 2, 1);
      responses('{2});
      expect_one(ST_NO_MATCH, 0, 2, 1);
      responses('{3});
      expect_one(ST_ILLEGAL_Y, 0, 2, 1);
      responses('{0, 2, 0});
      expect_one(ST_OK, 17, 6, 3);
      responses('{0, 3});
      expect_one(ST_ILLEGAL_Y, 3, 3, 2);  // illegal at a sync node
      responses('{0, 1, 2, 1});
      expect_one(ST_OK, 31, 9, 4);  // sync node 20: branch 0 whatever the response
      responses('{0, 0, 1});
      expect_one(ST_NO_MATCH, 7, 6, 3);
      // BUDGET at the root, mid-path, and a path weight equal to the budget.
      cw.budget = SUM_W'(1);
      expect_one(ST_BUDGET, 0, 0, 0);
      cw.budget = SUM_W'(0);
      expect_one(ST_BUDGET, 0, 0, 0);
      cw.budget = SUM_W'(5);
      responses('{0, 0});
      expect_one(ST_BUDGET, 7, 3, 2);
      cw.budget = SUM_W'(6);
      responses('{0, 0, 0});
      expect_one(ST_OK, 17, 6, 3);
      cw.budget = SUM_W'(9);
      responses('{0, 1, 2, 2});
      expect_one(ST_OK, 31, 9, 4);
      cw.budget = SUM_W'(8);
      responses('{0, 1, 2});
      expect_one(ST_BUDGET, 20, 6, 3);
      cw.budget = SUM_W'(2);
      responses('{1});
      expect_one(ST_OK, 5, 2, 1);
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
    // Random strays through whole RUNs of random trees.
    machine_random();
    for (int i = 0; i < 20; i++) begin
      tree_random(0);
      peers_random(.stray(40), .timeout_pm(20));
      run($urandom_range(1, 4));
    end
    p_stray = 0;
    tick(4);
    for (int c = 0; c < 5; c++)
      if (stray_by_kind[c] == 0) fail($sformatf("no stray of kind %0d was exercised", c));
    // Saturation at 255, cleared by reset only.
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
      cw.budget = SUM_W'(len * WMAX - 1);  // the last symbol would exceed it
      expect_one(ST_BUDGET, len - 1, (len - 1) * WMAX, len - 1);
    end
    // Back to back repeats of the longest chain.
    tree_chain(0, NODES, 1);
    cw.budget = SUM_W'(BUDGET_MAX);
    run(20);
    $display("latency: %0d always-ready experiments, verdict valid at start + 2L + %0d at worst",
             fast_count, worst_fast_excess);
    $display("latency: RUN word to res valid = (2L + %0d) + 2 through cmd_rx and res_tx",
             worst_fast_excess);
    if (fast_count < 2 * NODES) fail("too few always-ready experiments");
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
    cw.run_abort = 1'b1;
    tick();
    cw.run_abort = 1'b0;
    run(4);
    // ABORT while waiting for x_ready in the second experiment: two verdicts.
    for (int i = 0; i < 10; i++) plan_at(i, .sx(6), .yforce(0));
    start_run(5);
    while (!(ms == MS_XW && exp_started_in_run() == 2)) tick();
    cw.run_abort = 1'b1;
    tick();
    cw.run_abort = 1'b0;
    wait_idle();
    if (verdicts_in_run() != 2) fail($sformatf("ABORT: %0d verdicts", verdicts_in_run()));
    // ABORT while waiting for the response.
    for (int i = 0; i < 10; i++) plan_at(i, .lat(8), .yforce(1));
    start_run(5);
    while (!(ms == MS_YW && exp_started_in_run() == 3)) tick();
    cw.run_abort = 1'b1;
    tick();
    cw.run_abort = 1'b0;
    wait_idle();
    if (verdicts_in_run() != 3) fail($sformatf("ABORT: %0d verdicts", verdicts_in_run()));
    // ABORT while the verdict is held (not taken).
    vready_mode = 1;
    start_run(10);
    while (!(ms == MS_VRD && exp_started_in_run() == 1)) tick();
    cw.run_abort = 1'b1;
    tick();
    cw.run_abort = 1'b0;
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
    cw.run_abort = 1'b1;
    tick();
    cw.run_abort = 1'b0;
    wait_idle();
    run(3);
    // Random ABORTs.
    peers_random();
    for (int i = 0; i < 30; i++) begin
      tree_random(0);
      start_run($urandom_range(1, 8));
      tick($urandom_range(0, 40));
      while (!(ms == MS_XW || ms == MS_YW || (ms == MS_VRD && !vs.ready)) && busy_exp) tick();
      if (busy_exp) begin
        cw.run_abort = 1'b1;
        tick();
        cw.run_abort = 1'b0;
      end
      wait_idle();
    end
  endtask

  function automatic int exp_started_in_run();
    return exp_started - run_first_exp;
  endfunction

  function automatic int verdicts_in_run();
    return verdicts - run_first_verdict;
  endfunction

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
      start_run($urandom_range(1, 6));
      tick($urandom_range(0, 30));
      tree_random(1 - int'(active_q));
      request_swap($urandom_range(0, 20));
      wait_idle();
    end
  endtask

  // Trees VALIDATE would reject: the walker ends with NO_MATCH at the current node on a CHILD
  // naming an unused node, the node itself or a lower node, and at node 0 on an unused root.
  task automatic t_bad_tree();
    int chain_sum;
    for (int pass = 0; pass < 2; pass++) begin
      tree_bad(0);
      tree_bad(1);
      b_used[1][0] = 0;  // the shadow tree has every node but the root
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
      // low, repeats 0, stray count 0, walker_idle high, rd_bank = bank A.
      tick(3);
      if (active_q != 1'b0) fail("bench: pointer after reset");
      if (x_valid || vs.valid || busy || cw.busy || cw.repeats_left != 0 ||
          cw.state != WS_IDLE || int'(cw.stray_count) != stray_exp || !wb.walker_idle)
        fail("walker not in its reset state");
      // Back in operation.
      run($urandom_range(1, 3));
    end
  endtask

  // timeout_pm: share of steps that time out, per mille (-1: mostly none, some runs 3 %).
  task automatic t_random(input int runs, input int timeout_pm);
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
      start_run($urandom_range(1, 6));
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
        if (busy_exp) begin
          cw.run_abort = 1'b1;
          tick();
          cw.run_abort = 1'b0;
        end
      end
      if ($urandom_range(0, 29) == 0) begin
        tick($urandom_range(0, 100));
        do_reset($urandom_range(1, 3));
      end
      wait_idle();
      tick($urandom_range(0, 3));
    end
  endtask

  // ================================================================ main
  initial begin
    string test_name;
    int runs;
    int timeout_pm;
    cycle = 0;
    fail_count = 0;
    ref_idx = 0;
    tgt_idx = 0;
    rst_n = 1'b0;
    cw.run_start = 1'b0;
    cw.run_count = '0;
    cw.run_abort = 1'b0;
    cw.budget = SUM_W'(BUDGET_MAX);
    swap_req = 1'b0;
    active_q = 1'b0;
    vs.ready = 1'b0;
    plan_random = 1'b0;
    dir_jitter = 1'b0;
    p_stray = 0;
    p_idle_ready = 50;
    p_vready = 100;
    vready_mode = 2;
    worst_fast_excess = 0;
    tree_d1(0);
    tree_d2(1);
    machine_random();
    tgt_state = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("runs=%d", runs)) runs = 300;
    if (!$value$plusargs("timeout_pm=%d", timeout_pm)) timeout_pm = -1;
    tick(3);
    rst_n = 1'b1;
    tick(5);
    case (test_name)
      "outcomes": t_outcomes();
      "timeout": t_timeout();
      "stray": t_stray();
      "latency": t_latency();
      "repeat": t_repeat();
      "abort": t_abort();
      "swap": t_swap();
      "reset": t_reset();
      "start_with_swap": t_start_with_swap();
      "bad_tree": t_bad_tree();
      "random": t_random(runs, timeout_pm);
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    wait_idle();
    tick(5);
    if (verdicts == 0) fail("no verdict checked");
    if (fail_count != 0) $fatal(1, "%0d checks failed", fail_count);
    $display("walker %s: %0d experiments, %0d verdicts checked, %0d swaps, %0d resets", test_name,
             exp_started, verdicts, swap_count, reset_count);
    $display("  status OK %0d NO_MATCH %0d ILLEGAL_Y %0d TIMEOUT %0d BUDGET %0d; longest %0d steps",
             status_seen[0], status_seen[1], status_seen[2], status_seen[3], status_seen[4],
             max_steps_seen);
    $display("  strays: idle %0d, boundary %0d, x wait %0d, x-take cycle %0d, verdict held %0d",
             stray_by_kind[0], stray_by_kind[1], stray_by_kind[2], stray_by_kind[3],
             stray_by_kind[4]);
    if (fast_count > 0)
      $display(
          "  always-ready experiments %0d: verdict at start + 2L + %0d at worst",
          fast_count,
          worst_fast_excess
      );
    $display("TEST PASSED %s", test_name);
    $finish;
  end
endmodule

// tb_period_tmr: unit bench of period_tmr. A walker model answers start with RUNs of chosen
// length and outcome (run_idle, run_end, run_failed, run_cut), the bench plays cmd_rx's strobes
// (SET_PERIOD, the periodic arm, ABORT), and a model written from doc/spec.rst ("period_tmr")
// predicts every output and interrupt strobe in every cycle.
module tb_period_tmr #(
    parameter int RUN_W = 8
);
  import tb_unit_pkg::*;

  localparam int PER_W = 24;
  localparam logic [PER_W-1:0] PERIOD_RESET = '1;
  localparam int PERIOD_MIN = 64;
  localparam logic [PER_W-1:0] SAT = '1;
  localparam int WATCHDOG_CYC = 2_000_000;

  // ---------------------------------------------------------------- clock, reset, DUT
  tb_clk_rst_if #(.WATCHDOG_CYC(WATCHDOG_CYC)) cr ();
  logic clk;
  logic rst_n;
  assign clk   = cr.clk;
  assign rst_n = cr.rst_n;

  ctl_per_if #(.RUN_W(RUN_W)) ctl_if ();
  walk_per_if #(.RUN_W(RUN_W)) walk_if ();
  irq_evt_if evt_if ();

  period_tmr #(
      .RUN_W(RUN_W)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl_if.per),
      .walk (walk_if.per),
      .evt  (evt_if.per)
  );

  function automatic int unsigned rnd(int unsigned lo, int unsigned hi);
    return $urandom_range(hi, lo);
  endfunction

  // ---------------------------------------------------------------- cmd_rx side
  logic period_wr;
  logic [PER_W-1:0] period_val;
  logic arm;
  logic [RUN_W-1:0] arm_count;
  logic arm_stop;
  logic abort;
  assign ctl_if.period_wr = period_wr;
  assign ctl_if.period = period_val;
  assign ctl_if.arm = arm;
  assign ctl_if.arm_count = arm_count;
  assign ctl_if.arm_stop = arm_stop;
  assign ctl_if.abort = abort;

  // Requests from the test process, set at a falling edge and driven in the next cycle.
  bit req_period;
  logic [PER_W-1:0] req_period_val;
  bit req_arm;
  logic [RUN_W-1:0] req_arm_count;
  logic req_arm_stop;
  bit req_abort;
  bit req_plain;  // a RUN outside the periodic check (cmd_rx's run_start without arm)

  // ---------------------------------------------------------------- walker model
  typedef enum int {
    W_IDLE,
    W_RUN,
    W_END
  } wstate_e;
  wstate_e w_state;
  int w_left;
  bit w_failed;
  bit w_cut;
  bit w_idle_at_end;
  logic run_idle;
  logic run_end;
  logic run_failed;
  logic run_cut;
  assign walk_if.run_idle = run_idle;
  assign walk_if.run_end = run_end;
  assign walk_if.run_failed = run_failed;
  assign walk_if.run_cut = run_cut;

  // Knobs of the walker model and of the random stimulus.
  string test_name;
  int run_lo;  // RUN length in cycles, uniform in [run_lo, run_hi]
  int run_hi;
  int fail_pct;  // probability a RUN has a non-OK verdict
  int cancel_pct;  // probability a RUN is cut short (repeats cancelled)
  int idle_end_pct;  // probability run_idle is already high in the run_end cycle
  bit force_fail;  // the next RUN fails
  bit force_cut;  // the next RUN is cut short
  int force_len;  // the next RUN's length, if > 0
  bit random_cmds;  // the stimulus process sends random SET_PERIOD, arm, ABORT and plain RUNs
  int period_lo;
  int period_hi;
  int per_wr_pct;  // per mille per cycle
  int abort_pm;  // per mille per cycle
  int arm_pct;  // per cycle, while arming is possible
  int plain_pct;

  // One edge of the walker model, after the reference model's step of the same edge.
  task automatic walker_step();
    bit begin_run;
    bit go_idle;
    begin_run = 1'b0;
    go_idle   = 1'b0;
    if (!rst_n) begin
      w_state = W_IDLE;
    end else begin
      // A RUN begins on period_tmr's start, on the arm (cmd_rx's run_start) or on a plain RUN;
      // ABORT with the check active and no RUN in progress makes the all-zero SUMMARY, a RUN
      // that ends cut short and without a failure.
      case (w_state)
        W_IDLE: begin
          if (walk_if.start || arm || plain_q) begin
            begin_run = 1'b1;
          end else if (abort && walk_if.active) begin
            w_state = W_RUN;
            w_left = rnd(1, 3);
            w_failed = 1'b0;
            w_cut = 1'b1;
          end
        end
        W_RUN: begin
          if (abort) begin
            w_cut = 1'b1;
            if (w_left > 4) w_left = rnd(1, 4);
          end
          w_left--;
          if (w_left <= 0) w_state = W_END;
        end
        default: begin  // W_END
          if (walk_if.start) begin_run = 1'b1;
          else go_idle = 1'b1;
        end
      endcase
      if (begin_run) begin
        w_state = W_RUN;
        w_left = (force_len > 0) ? force_len : rnd(run_lo, run_hi);
        w_failed = force_fail || (rnd(0, 99) < fail_pct);
        w_cut = force_cut || (rnd(0, 99) < cancel_pct);
        force_len = 0;
        force_fail = 1'b0;
        force_cut = 1'b0;
      end else if (go_idle) begin
        w_state = W_IDLE;
      end
    end
    // run_idle may rise in the run_end cycle only when that end does not end the check, so the
    // start-and-end cycle stays within what the specification defines.
    w_idle_at_end = (w_state == W_END) && !w_cut && !(w_failed && m_stop) &&
        (rnd(0, 99) < idle_end_pct);
    run_idle <= (w_state == W_IDLE) || w_idle_at_end;
    run_end <= (w_state == W_END);
    run_failed <= (w_state == W_END) ? w_failed : 1'($urandom());
    run_cut <= (w_state == W_END) ? w_cut : 1'($urandom());
  endtask

  // cmd_rx's strobes: one cycle each, from the requests or the random stimulus; last in the
  // edge, so the walker and model state of the next cycle decide what may be sent.
  bit plain_q;
  task automatic cmd_step();
    bit do_period;
    bit do_arm;
    bit do_abort;
    bit do_plain;
    logic [PER_W-1:0] value;
    do_period = req_period;
    do_arm = req_arm;
    do_abort = req_abort;
    do_plain = req_plain;
    value = req_period_val;
    req_period = 1'b0;
    req_arm = 1'b0;
    req_abort = 1'b0;
    req_plain = 1'b0;
    if (random_cmds && rst_n) begin
      if (rnd(0, 999) < per_wr_pct) begin
        do_period = 1'b1;
        value = PER_W'(rnd(period_lo, period_hi));
      end
      // A periodic RUN word or a plain RUN is accepted only with the walker idle and no check
      // active (cmd_rx's BUSY and PERIODIC checks); the next cycle's state decides it here.
      if (!do_period && arm_ok() && rnd(0, 99) < arm_pct) do_arm = 1'b1;
      else if (!do_period && arm_ok() && rnd(0, 99) < plain_pct) do_plain = 1'b1;
      else if (!do_period && rnd(0, 999) < abort_pm) do_abort = 1'b1;
    end
    if (do_arm && random_cmds) req_arm_count = RUN_W'(rnd(1, 2 ** RUN_W - 1));
    period_wr <= do_period && rst_n;
    period_val <= do_period ? value : PER_W'($urandom());
    arm <= do_arm && rst_n;
    arm_count <= do_arm ? req_arm_count : RUN_W'($urandom());
    arm_stop <= do_arm ? (random_cmds ? 1'(rnd(0, 1)) : req_arm_stop) : 1'($urandom());
    abort <= do_abort && rst_n;
    plain_q <= do_plain && rst_n;
  endtask

  // Whether a RUN word could be accepted for the next cycle: the walker is idle in it and no
  // check is active (cmd_rx's BUSY and PERIODIC checks).
  function automatic bit arm_ok();
    return w_state == W_IDLE && !m_active && !m_pending;
  endfunction

  // ---------------------------------------------------------------- reference model
  logic [PER_W-1:0] m_period;
  bit m_active;
  bit m_pending;
  bit m_per_run;
  logic [RUN_W-1:0] m_count;
  bit m_stop;
  logic [PER_W-1:0] m_cnt;
  logic [PER_W-1:0] m_done;
  logic [PER_W-1:0] m_failed;
  logic [PER_W-1:0] m_over;
  bit m_fresh;
  int n_starts;
  int n_period_starts;
  int n_overruns;
  int n_pending_starts;
  int n_fail_evt;
  int n_run_done;
  int n_ends_check;
  int n_abort_start_cycle;
  int n_start_at_end;
  int last_period_start;
  int start_cycles[$];  // cycles of every start, arm and overrun, for the directed tests
  int arm_cycles[$];
  int over_cycles[$];

  function automatic logic [PER_W-1:0] sat_inc(logic [PER_W-1:0] value, bit inc);
    return (inc && value != SAT) ? value + 1'b1 : value;
  endfunction

  task automatic model_step();
    bit period_start;
    bit start_period;
    bit start_pending;
    bit want_start;
    bit want_over;
    bit end_per;
    bit want_fail;
    bit end_check;
    bit active_next;
    bit want_done;
    if (!rst_n) begin
      m_period = PERIOD_RESET;
      m_active = 1'b0;
      m_pending = 1'b0;
      m_per_run = 1'b0;
      m_done = '0;
      m_failed = '0;
      m_over = '0;
      m_fresh = 1'b1;
    end else begin
      period_start = m_active && (m_cnt == '0);
      start_period = period_start && run_idle && !m_pending && !abort;
      start_pending = m_pending && run_idle && !abort;
      want_start = start_period || start_pending;
      want_over = period_start && !start_period;
      end_per = run_end && m_per_run;
      want_fail = end_per && run_failed;
      end_check = end_per && (run_cut || (run_failed && m_stop));
      active_next = abort ? 1'b0 : (arm ? 1'b1 : (end_check ? 1'b0 : m_active));
      want_done = run_end && !active_next;

      // Outputs of this cycle.
      void'(check_known(
          {
            walk_if.start,
            walk_if.active,
            ctl_if.active,
            ctl_if.pending,
            evt_if.period_fail,
            evt_if.overrun,
            evt_if.run_done
          },
          "period_tmr control outputs"
      ));
      void'(check_eq(ctl_if.active, m_active, "ctl.active"));
      void'(check_eq(walk_if.active, m_active, "walk.active"));
      void'(check_eq(ctl_if.pending, m_pending, "pending"));
      void'(check_eq(ctl_if.period_q, m_period, "period_q"));
      void'(check_eq(ctl_if.periods_done, m_done, "periods_done"));
      void'(check_eq(ctl_if.periods_failed, m_failed, "periods_failed"));
      void'(check_eq(ctl_if.overruns, m_over, "overruns"));
      if (m_active) begin
        void'(check_eq(ctl_if.count, m_count, "count of the active check"));
        void'(check_eq(ctl_if.stop, m_stop, "stop of the active check"));
      end
      if (!check_eq(
              walk_if.start,
              want_start,
              $sformatf(
                  "start (period start %0d, pending %0d, run_idle %0d, abort %0d)",
                  period_start,
                  m_pending,
                  run_idle,
                  abort)
          ))
        $display("  counter %0d, period %0d", m_cnt, m_period);
      if (want_start) void'(check_eq(walk_if.count, m_count, "walk.count with start"));
      void'(check_eq(evt_if.overrun, want_over, "irq OVERRUN strobe"));
      void'(check_eq(evt_if.period_fail, want_fail, "irq PERIOD_FAIL strobe"));
      void'(check_eq(evt_if.run_done, want_done, "irq RUN_DONE strobe"));

      // Statistics and the directed tests' logs.
      if (arm) arm_cycles.push_back(cycle_now);
      if (want_start) begin
        n_starts++;
        start_cycles.push_back(cycle_now);
      end
      if (period_start) begin
        n_period_starts++;
        if (abort) n_abort_start_cycle++;
      end
      if (want_over) begin
        n_overruns++;
        over_cycles.push_back(cycle_now);
      end
      if (start_pending) n_pending_starts++;
      if (want_start && run_end) n_start_at_end++;
      if (want_fail) n_fail_evt++;
      if (want_done) n_run_done++;
      if (end_check) n_ends_check++;

      // The edge.
      if (arm) begin
        m_count = arm_count;
        m_stop  = arm_stop;
      end
      if (arm || period_start) m_cnt = m_period - 1'b1;
      else m_cnt = m_cnt - 1'b1;
      m_pending = (abort || end_check) ? 1'b0 : (want_over ? 1'b1 : (start_pending ? 1'b0 :
                                                                     m_pending));
      m_per_run = (arm || want_start) ? 1'b1 : (run_end ? 1'b0 : m_per_run);
      m_done = sat_inc(m_done, end_per);
      m_failed = sat_inc(m_failed, want_fail);
      m_over = sat_inc(m_over, want_over);
      if (period_wr) m_period = period_val;
      m_active = active_next;
      m_fresh  = 1'b0;
    end
  endtask

  always @(posedge clk) begin : bench_cycle
    model_step();
    walker_step();
    cmd_step();
  end

  // The registered outputs do not follow an input in the same cycle.
  int n_probes;
  always @(posedge clk) begin : comb_probe
    logic [4*PER_W+2:0] regs_before;
    logic keep_idle;
    logic keep_end;
    logic keep_abort;
    logic keep_wr;
    if (rst_n) begin
      #2;
      regs_before = {
        ctl_if.active,
        ctl_if.pending,
        walk_if.active,
        ctl_if.period_q,
        ctl_if.periods_done,
        ctl_if.periods_failed,
        ctl_if.overruns
      };
      keep_idle = run_idle;
      keep_end = run_end;
      keep_abort = abort;
      keep_wr = period_wr;
      run_idle = !keep_idle;
      run_end = !keep_end;
      abort = !keep_abort;
      period_wr = !keep_wr;
      #1;
      if (regs_before !== {ctl_if.active, ctl_if.pending, walk_if.active, ctl_if.period_q,
                           ctl_if.periods_done, ctl_if.periods_failed, ctl_if.overruns})
        error("a registered output of period_tmr follows an input in the same cycle");
      run_idle = keep_idle;
      run_end = keep_end;
      abort = keep_abort;
      period_wr = keep_wr;
      n_probes++;
    end
  end

  // ---------------------------------------------------------------- directed helpers
  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Each sends its strobe in the cycle after the next falling edge and returns at the edge that
  // ends that cycle.
  task automatic send_period(int value);
    @(negedge clk);
    req_period = 1'b1;
    req_period_val = PER_W'(value);
    @(posedge clk);
    @(posedge clk);
  endtask

  task automatic send_arm(int count, bit stop, output int strobe_cycle);
    @(negedge clk);
    req_arm = 1'b1;
    req_arm_count = RUN_W'(count);
    req_arm_stop = stop;
    @(posedge clk);
    @(posedge clk);
    #1;
    strobe_cycle = arm_cycles[$];
  endtask

  task automatic send_abort(output int strobe_cycle);
    @(negedge clk);
    req_abort = 1'b1;
    @(posedge clk);
    @(posedge clk);
    #1;
    strobe_cycle = cycle_now - 1;
  endtask

  task automatic send_plain();
    @(negedge clk);
    req_plain = 1'b1;
    @(posedge clk);
    @(posedge clk);
  endtask

  task automatic wait_inactive(int limit);
    int waited;
    waited = 0;
    while ((m_active || w_state != W_IDLE) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    void'(check(waited < limit, "periodic check did not end"));
    idle(2);
  endtask

  // Waits for the falling edge before the cycle in which the model's counter is `left`, so a
  // request sent then lands in the period-start cycle when left = 1.
  task automatic align_to_start(int left);
    do @(negedge clk); while (!(m_active && m_cnt == PER_W'(left)));
  endtask

  task automatic apply_reset(int cycles);
    cr.reset(cycles);
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------- tests
  task automatic t_reset_state();
    idle(5);
    void'(check(ctl_if.period_q === PERIOD_RESET, "period reset value 2^24-1"));
    void'(check(!ctl_if.active && !ctl_if.pending && !walk_if.active, "inactive out of reset"));
    void'(check(
        ctl_if.periods_done === '0 && ctl_if.periods_failed === '0 && ctl_if.overruns === '0,
        "counters 0 out of reset"
    ));
    // A RUN outside a check: RUN_DONE at its end, no period counted.
    run_lo = 5;
    run_hi = 5;
    send_plain();
    idle(12);
    void'(check(n_run_done == 1, "RUN_DONE at the end of a RUN outside a check"));
    void'(check(ctl_if.periods_done === '0, "a RUN outside a check counted as a period"));
    // A check at the reset period: nothing starts for 2^24-1 cycles; reset in operation.
    begin
      int armed;
      send_arm(3, 1'b0, armed);
      idle(300);
      void'(check(n_period_starts == 0, "a period start long before 2^24-1 cycles"));
      apply_reset(3);
      idle(4);
      void'(check(
          !ctl_if.active && ctl_if.period_q === PERIOD_RESET && ctl_if.periods_done === '0,
          "reset in operation"
      ));
    end
  endtask

  task automatic t_grid();
    int armed;
    int prev;
    // RUNs shorter than the period: starts every P cycles start to start, counted from the
    // arm strobe, at P = PERIOD_MIN and a longer period.
    for (int i = 0; i < 3; i++) begin
      int period;
      period = (i == 0) ? PERIOD_MIN : ((i == 1) ? 100 : 257);
      send_period(period);
      run_lo = 10;
      run_hi = PERIOD_MIN - 20;
      start_cycles.delete();
      send_arm(2 ** RUN_W - 1, 1'b0, armed);
      idle(period * 6 + 2);
      void'(check(
          start_cycles.size() == 6,
          $sformatf(
              "P=%0d: %0d starts in 6 periods", period, start_cycles.size())
      ));
      prev = armed;
      foreach (start_cycles[j]) begin
        void'(check(
            start_cycles[j] - prev == period,
            $sformatf(
                "P=%0d: start %0d cycles after the previous (or the arm)",
                period,
                start_cycles[j] - prev)
        ));
        prev = start_cycles[j];
      end
      void'(check(ctl_if.periods_done >= 6, "periods_done"));
      void'(check(n_overruns == 0, "overrun with RUNs shorter than the period"));
      send_abort(armed);
      wait_inactive(100);
    end
  endtask

  task automatic t_overrun();
    int armed;
    int first_end;
    send_period(80);
    // First RUN longer than a period: overrun at the period start, the pending start in the
    // first cycle the walker is idle again, and the grid unchanged.
    start_cycles.delete();
    over_cycles.delete();
    force_len = 100;
    run_lo = 20;
    run_hi = 20;
    send_arm(4, 1'b0, armed);
    idle(80 * 4 + 2);
    void'(check(over_cycles.size() >= 1 && over_cycles[0] == armed + 80, "overrun at the start"));
    void'(check(
        start_cycles.size() >= 1 && start_cycles[0] > armed + 80,
        "the pending start before the RUN ended"
    ));
    if (start_cycles.size() >= 2)
      void'(check(start_cycles[1] == armed + 160, "the grid moved by the delayed start"));
    void'(check(ctl_if.overruns === PER_W'(1), "overruns after one overrun"));
    // A RUN over two periods: two overruns, one pending start.
    over_cycles.delete();
    start_cycles.delete();
    force_len = 200;
    idle(80 * 5);
    void'(check(over_cycles.size() >= 2, "two period starts during a long RUN"));
    void'(check(n_pending_starts >= 2, "pending starts"));
    // The pending start in the cycle the RUN ends: run_idle high in the run_end cycle.
    idle_end_pct = 100;
    force_len = 100;
    idle(80 * 4);
    void'(check(n_start_at_end > 0, "no start in a run_end cycle"));
    idle_end_pct = 0;
    send_abort(armed);
    wait_inactive(400);
  endtask

  task automatic t_period_write();
    int armed;
    int stamp;
    send_period(100);
    run_lo = 5;
    run_hi = 30;
    start_cycles.delete();
    send_arm(1, 1'b0, armed);
    // A write in the middle of the first period: it takes effect at the next start, so the
    // first period is still 100 long and the second 70.
    idle(40);
    send_period(70);
    idle(100 + 70 + 5 - 40 - 2);
    void'(check(
        start_cycles.size() == 2 && start_cycles[0] == armed + 100 &&
                start_cycles[1] == armed + 170,
        "SET_PERIOD mid-period"
    ));
    // A write in the period-start cycle itself: the period just starting is the old one.
    align_to_start(1);
    start_cycles.delete();
    req_period = 1'b1;
    req_period_val = PER_W'(64);
    idle(1 + 70 + 64 + 2);
    void'(check(start_cycles.size() == 3, "starts after SET_PERIOD in a period-start cycle"));
    if (start_cycles.size() == 3) begin
      stamp = start_cycles[0];
      void'(check(
          start_cycles[1] == stamp + 70 && start_cycles[2] == stamp + 70 + 64,
          "SET_PERIOD in a period-start cycle"
      ));
    end
    send_abort(armed);
    wait_inactive(200);
  endtask

  task automatic t_fail_stop();
    int armed;
    int fails;
    send_period(90);
    run_lo = 10;
    run_hi = 40;
    // stop = 0: a failing period counts and raises PERIOD_FAIL, the check goes on.
    fails = n_fail_evt;
    force_fail = 1'b1;
    send_arm(2, 1'b0, armed);
    idle(90 * 3);
    void'(check(m_active && n_fail_evt == fails + 1, "stop = 0: the check ends on a failure"));
    void'(check(ctl_if.periods_failed === PER_W'(1), "periods_failed"));
    // stop = 1 is latched at the arm: abort and re-arm with it.
    send_abort(armed);
    wait_inactive(200);
    fails = n_run_done;
    force_fail = 1'b1;
    send_arm(2, 1'b1, armed);
    wait_inactive(200);
    void'(check(n_run_done == fails + 1, "RUN_DONE at the failing RUN that stops the check"));
    void'(check(ctl_if.periods_failed === PER_W'(2), "periods_failed after the stop"));
    // stop = 1 with OK periods, then a failing one later.
    send_arm(2, 1'b1, armed);
    idle(90 * 3);
    void'(check(m_active, "stop = 1 ended the check without a failure"));
    fail_pct = 100;
    wait_inactive(300);
    fail_pct = 0;
    // A cut RUN (repeats cancelled) ends the check whatever stop says.
    send_arm(2, 1'b0, armed);
    idle(90 * 2);
    force_cut = 1'b1;
    wait_inactive(300);
    void'(check(n_ends_check >= 3, "checks ended by their RUN"));
  endtask

  task automatic t_abort();
    int armed;
    int aborted;
    int done_before;
    send_period(100);
    run_lo = 30;
    run_hi = 30;
    // ABORT while the first RUN runs: active falls at once, the RUN ends later with RUN_DONE.
    send_arm(3, 1'b0, armed);
    idle(5);
    done_before = n_run_done;
    send_abort(aborted);
    #1;
    void'(check(!ctl_if.active && !walk_if.active, "active after ABORT"));
    wait_inactive(100);
    void'(check(n_run_done == done_before + 1, "RUN_DONE at the end of the aborted RUN"));
    // ABORT between periods: the walker's all-zero SUMMARY ends the check.
    send_arm(3, 1'b0, armed);
    idle(60);
    send_abort(aborted);
    wait_inactive(100);
    void'(check(n_run_done == done_before + 2, "RUN_DONE at the all-zero SUMMARY"));
    // ABORT in a period-start cycle: no start; the start counts as an overrun and nothing is
    // left pending.
    send_arm(3, 1'b0, armed);
    align_to_start(1);
    req_abort = 1'b1;
    @(posedge clk);
    @(posedge clk);
    #1;
    void'(check(n_abort_start_cycle == 1, "bench timing: ABORT in the period-start cycle"));
    #1;
    void'(check(!ctl_if.active && !ctl_if.pending, "active or pending after ABORT at a start"));
    wait_inactive(100);
    // ABORT with a start pending.
    force_len = 150;
    send_arm(3, 1'b0, armed);
    idle(110);
    void'(check(ctl_if.pending === 1'b1, "no pending start behind a long RUN"));
    send_abort(aborted);
    #1;
    void'(check(!ctl_if.pending, "pending after ABORT"));
    wait_inactive(200);
  endtask

  // 2^24 periods or overruns take over 10^9 cycles even at PERIOD_MIN, so the three counters are
  // deposited (hierarchically, in the design's count registers) three below their saturation
  // value, and the model with them; periods with failing RUNs longer than two periods then take
  // each counter to 2^24-1 and past it.
  task automatic t_saturate();
    int armed;
    logic [PER_W-1:0] near;
    near = SAT - 2'd3;
    @(negedge clk);
    dut.done_count_q = near;
    dut.failed_count_q = near;
    dut.overrun_count_q = near;
    dut.u_period_tmr_chk.counts_deposited = 1'b1;
    m_done = near;
    m_failed = near;
    m_over = near;
    @(negedge clk);
    dut.u_period_tmr_chk.counts_deposited = 1'b0;
    send_period(PERIOD_MIN);
    run_lo   = 3 * PERIOD_MIN;
    run_hi   = 3 * PERIOD_MIN;
    fail_pct = 100;
    send_arm(1, 1'b0, armed);
    idle(PERIOD_MIN * 30);
    void'(check(
        ctl_if.overruns === SAT && ctl_if.periods_done === SAT && ctl_if.periods_failed === SAT,
        "counters not saturated at 2^24-1"
    ));
    void'(check(n_overruns >= 6 && n_fail_evt >= 6, "too few events to pass saturation"));
    send_abort(armed);
    wait_inactive(400);
    void'(check(
        ctl_if.overruns === SAT && ctl_if.periods_done === SAT && ctl_if.periods_failed === SAT,
        "a saturated counter moved"
    ));
  endtask

  task automatic t_random(int cycles);
    random_cmds = 1'b1;
    for (int round = 0; round < 8; round++) begin
      period_lo = PERIOD_MIN;
      period_hi = rnd(PERIOD_MIN, 300);
      run_lo = 1;
      run_hi = rnd(10, 2 * period_hi);
      fail_pct = rnd(0, 40);
      cancel_pct = rnd(0, 10);
      idle_end_pct = rnd(0, 50);
      per_wr_pct = rnd(0, 10);
      abort_pm = rnd(0, 5);
      arm_pct = rnd(5, 50);
      plain_pct = rnd(0, 20);
      idle(cycles / 8);
      if (round % 3 == 1) begin
        random_cmds = 1'b0;
        apply_reset(rnd(1, 4));
        random_cmds = 1'b1;
      end
    end
    random_cmds = 1'b0;
    idle(4);
    $display("starts %0d (pending %0d, at a run_end %0d), period starts %0d, overruns %0d",
             n_starts, n_pending_starts, n_start_at_end, n_period_starts, n_overruns);
    $display("PERIOD_FAIL %0d, RUN_DONE %0d, checks ended by their RUN %0d, ABORT at a start %0d",
             n_fail_evt, n_run_done, n_ends_check, n_abort_start_cycle);
    void'(check(
        n_overruns > 0 && n_pending_starts > 0 && n_fail_evt > 0 && n_ends_check > 0,
        "random stimulus missed overruns, pending starts, failures or stops"
    ));
  endtask

  // ---------------------------------------------------------------- main
  initial begin
    int cycles;
    period_wr = 1'b0;
    arm = 1'b0;
    abort = 1'b0;
    plain_q = 1'b0;
    req_period = 1'b0;
    req_arm = 1'b0;
    req_abort = 1'b0;
    req_plain = 1'b0;
    req_arm_count = '0;
    req_arm_stop = 1'b0;
    req_period_val = '0;
    run_lo = 5;
    run_hi = 20;
    fail_pct = 0;
    cancel_pct = 0;
    idle_end_pct = 0;
    force_fail = 1'b0;
    force_cut = 1'b0;
    force_len = 0;
    random_cmds = 1'b0;
    period_lo = PERIOD_MIN;
    period_hi = 200;
    per_wr_pct = 0;
    abort_pm = 0;
    arm_pct = 0;
    plain_pct = 0;
    n_probes = 0;
    if (!$value$plusargs("test=%s", test_name)) fatal_error("no +test=<name>");
    test_start(test_name);
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200000;
    cr.wait_cycles(4);
    cr.rst_n = 1'b1;
    @(posedge clk);
    case (test_name)
      "reset_state": t_reset_state();
      "grid": t_grid();
      "overrun": t_overrun();
      "period_write": t_period_write();
      "fail_stop": t_fail_stop();
      "abort": t_abort();
      "saturate": t_saturate();
      "random": t_random(cycles);
      default: fatal_error($sformatf("unknown test %s", test_name));
    endcase
    idle(4);
    $display("%0d same-cycle independence probes", n_probes);
    test_finish(20);
  end
endmodule

// tb_trace_buf: unit bench of trace_buf. A walker model sends experiments (start, steps with
// and without response, end with a verdict), the bench plays cmd_rx's TRACE_MODE strobe and
// READ_EXT index, and a model written from doc/spec.rst ("trace_buf") predicts the kept trace,
// its header, every entry view and the trace_kept strobe in every cycle.
module tb_trace_buf #(
    parameter int X_W = 2,
    parameter int Y_W = 2,
    parameter int NODES = 32,
    parameter int W_W = 4,
    parameter int LABEL_W = 5,
    parameter int RUN_W = 8
);
  import tb_unit_pkg::*;

  localparam int NODE_W = $clog2(NODES);
  localparam int VAL_W = (NODE_W > LABEL_W) ? NODE_W : LABEL_W;
  localparam int SUM_W = $clog2(NODES * (2 ** W_W - 1) + 1);
  localparam int STEP_W = $clog2(NODES + 1);
  localparam logic [1:0] M_OFF = 2'd0;
  localparam logic [1:0] M_FIRST_FAIL = 2'd1;
  localparam logic [1:0] M_LAST_FAIL = 2'd2;
  localparam logic [1:0] M_ALL = 2'd3;
  localparam logic [2:0] ST_OK = 3'd0;
  localparam int WATCHDOG_CYC = 2_000_000;

  // ---------------------------------------------------------------- clock, reset, DUT
  tb_clk_rst_if #(.WATCHDOG_CYC(WATCHDOG_CYC)) cr ();
  logic clk;
  logic rst_n;
  assign clk   = cr.clk;
  assign rst_n = cr.rst_n;

  ctl_trace_if #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W),
      .RUN_W(RUN_W)
  ) ctl_if ();
  walk_trace_if #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W),
      .RUN_W(RUN_W)
  ) walk_if ();
  irq_evt_if evt_if ();

  trace_buf #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W),
      .RUN_W(RUN_W)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl_if.trace),
      .walk (walk_if.trace),
      .evt  (evt_if.trace)
  );

  function automatic int unsigned rnd(int unsigned lo, int unsigned hi);
    return $urandom_range(hi, lo);
  endfunction

  typedef struct packed {
    logic [NODE_W-1:0] node;
    logic [X_W-1:0] x;
    logic [Y_W-1:0] y;
    logic has_y;
  } entry_t;

  typedef struct packed {
    logic [2:0] status;
    logic [VAL_W-1:0] leaf;
    logic [SUM_W-1:0] weight_sum;
    logic [STEP_W-1:0] steps;
    logic [RUN_W-1:0] index;
  } verdict_t;
  localparam int ENTRY_BITS = $bits(entry_t);
  localparam int VERDICT_BITS = $bits(verdict_t);

  // One experiment as the walker reports it.
  typedef struct {
    entry_t steps[$];
    verdict_t verdict;
    bit end_with_last;  // exp_end in the cycle of the last step_valid
  } exp_t;

  // ---------------------------------------------------------------- walker and cmd_rx side
  logic exp_start;
  logic step_valid;
  entry_t step;
  logic exp_end;
  verdict_t fin;
  logic mode_wr;
  logic [1:0] mode_val;
  logic [NODE_W-1:0] rd_index;
  assign walk_if.exp_start = exp_start;
  assign walk_if.step_valid = step_valid;
  assign walk_if.step_node = step.node;
  assign walk_if.step_x = step.x;
  assign walk_if.step_y = step.y;
  assign walk_if.step_has_y = step.has_y;
  assign walk_if.exp_end = exp_end;
  assign walk_if.end_status = fin.status;
  assign walk_if.end_leaf = fin.leaf;
  assign walk_if.end_weight_sum = fin.weight_sum;
  assign walk_if.end_steps = fin.steps;
  assign walk_if.end_index = fin.index;
  assign ctl_if.mode_wr = mode_wr;
  assign ctl_if.mode = mode_val;
  assign ctl_if.rd_index = rd_index;

  string test_name;
  exp_t exp_q[$];  // experiments the walker model is still to send
  int fail_pct;  // random experiments: probability of a non-OK verdict
  int step_gap_max;  // cycles between step_valids, 2..step_gap_max
  int end_with_last_pct;
  int mode_wr_pm;  // random TRACE_MODE strobes, per mille per cycle
  bit random_exps;  // the walker model makes random experiments when its queue is empty
  bit random_index;  // rd_index changes every cycle; otherwise it holds rd_index_hold
  logic [NODE_W-1:0] rd_index_hold;
  int max_steps;  // longest random experiment
  bit req_mode;  // directed TRACE_MODE, set at a falling edge, driven in the next cycle
  logic [1:0] req_mode_val;
  bit req_mode_at_end;  // directed TRACE_MODE in the next exp_end cycle
  logic [1:0] req_mode_at_end_val;

  // Walker model state.
  typedef enum int {
    E_IDLE,
    E_STEPS,
    E_END
  } estate_e;
  estate_e e_state;
  exp_t e_cur;
  int e_wait;
  int e_next_step;
  int run_index;
  bit exp_end_next;  // the walker model's exp_end for the next cycle

  function automatic logic [2:0] random_status(bit fail);
    logic [2:0] codes[5] = '{3'd1, 3'd2, 3'd3, 3'd4, 3'd6};
    return fail ? codes[rnd(0, 4)] : ST_OK;
  endfunction

  function automatic exp_t random_exp();
    exp_t exp;
    int   n;
    bit   fail;
    fail = (rnd(0, 99) < fail_pct);
    n = rnd(0, max_steps);
    if (rnd(0, 9) == 0) n = max_steps;
    for (int i = 0; i < n; i++) begin
      entry_t ent;
      ent.node = NODE_W'(rnd(0, NODES - 1));
      ent.x = X_W'($urandom());
      ent.has_y = 1'b1;
      ent.y = Y_W'($urandom());
      exp.steps.push_back(ent);
    end
    exp.verdict.status = random_status(fail);
    // A symbol taken whose response never came: the last step of a TIMEOUT or BANK_ERROR.
    if (n > 0 && (exp.verdict.status == 3'd3 || exp.verdict.status == 3'd6) && rnd(0, 1) == 1) begin
      exp.steps[n-1].has_y = 1'b0;
      exp.steps[n-1].y = '0;
    end
    exp.verdict.leaf = VAL_W'($urandom());
    exp.verdict.weight_sum = SUM_W'($urandom());
    exp.verdict.steps = STEP_W'(n);
    exp.verdict.index = '0;
    exp.end_with_last = (n > 0) && (rnd(0, 99) < end_with_last_pct);
    return exp;
  endfunction

  // One edge of the walker model: the outputs for the next cycle.
  task automatic walker_step();
    bit do_start;
    bit do_step;
    bit do_end;
    do_start = 1'b0;
    do_step  = 1'b0;
    do_end   = 1'b0;
    if (!rst_n) begin
      e_state = E_IDLE;
      e_wait = 1;
      run_index = 0;
    end else begin
      case (e_state)
        E_IDLE: begin
          if (e_wait > 0) begin
            e_wait--;
          end else if (exp_q.size() > 0 || random_exps) begin
            e_cur = (exp_q.size() > 0) ? exp_q.pop_front() : random_exp();
            run_index = (rnd(0, 7) == 0) ? 1 : run_index + 1;
            e_cur.verdict.index = RUN_W'(run_index);
            do_start = 1'b1;
            e_next_step = 0;
            e_wait = 2 + rnd(0, step_gap_max - 2);
            e_state = E_STEPS;
          end
        end
        E_STEPS: begin
          if (e_wait > 0) begin
            e_wait--;
          end else if (e_next_step < e_cur.steps.size()) begin
            do_step = 1'b1;
            e_next_step++;
            e_wait = 1 + rnd(0, step_gap_max - 2);
            if (e_next_step == e_cur.steps.size() && e_cur.end_with_last) begin
              do_end  = 1'b1;
              e_state = E_IDLE;
              e_wait  = rnd(0, 3);
            end
          end else begin
            do_end  = 1'b1;
            e_state = E_IDLE;
            e_wait  = rnd(0, 3);
          end
        end
        default: e_state = E_IDLE;
      endcase
    end
    exp_start <= do_start;
    step_valid <= do_step;
    step <= do_step ? e_cur.steps[e_next_step-1] : entry_t'(ENTRY_BITS'($urandom()));
    exp_end <= do_end;
    fin <= do_end ? e_cur.verdict : verdict_t'(VERDICT_BITS'({$urandom(), $urandom()}));
    exp_end_next = do_end;
  endtask

  task automatic cmd_step();
    bit do_mode;
    logic [1:0] value;
    do_mode = 1'b0;
    value   = 2'($urandom());
    if (req_mode) begin
      do_mode = 1'b1;
      value = req_mode_val;
      req_mode = 1'b0;
    end else if (req_mode_at_end && exp_end_next) begin
      do_mode = 1'b1;
      value = req_mode_at_end_val;
      req_mode_at_end = 1'b0;
    end else if (rnd(0, 999) < mode_wr_pm) begin
      do_mode = 1'b1;
    end
    mode_wr  <= do_mode && rst_n;
    mode_val <= value;
    rd_index <= random_index ? NODE_W'(rnd(0, NODES - 1)) : rd_index_hold;
  endtask

  // ---------------------------------------------------------------- reference model
  logic [1:0] m_mode;
  bit m_kept;
  bit m_frozen;
  logic [1:0] m_seq;
  bit m_recording;
  entry_t m_rec[$];
  entry_t m_kbuf[$];
  verdict_t m_khdr;
  int n_kept[4];
  int n_offered[4];
  int n_keep_with_step;
  int n_rearm_at_end;
  int n_max_len;
  int n_no_y;
  int n_reads_invalid;

  task automatic model_step();
    bit keep;
    logic [1:0] mode_now;
    bit frozen_now;
    verdict_t zero_hdr;
    entry_t ent;
    if (!rst_n) begin
      m_mode = M_OFF;
      m_kept = 1'b0;
      m_frozen = 1'b0;
      m_seq = '0;
      m_recording = 1'b0;
      m_rec.delete();
      m_kbuf.delete();
      m_khdr = '0;
    end else begin
      // The kept view of this cycle.
      zero_hdr = '0;
      void'(check_known(
          {
            ctl_if.kept,
            ctl_if.frozen,
            ctl_if.recording,
            ctl_if.seq,
            ctl_if.mode_q,
            ctl_if.entry_valid,
            evt_if.trace_kept
          },
          "trace_buf control outputs"
      ));
      void'(check_eq(ctl_if.mode_q, m_mode, "mode_q"));
      void'(check_eq(ctl_if.kept, m_kept, "kept"));
      void'(check_eq(ctl_if.frozen, m_frozen, "frozen"));
      // With no trace kept the READ_EXT view is all zero (spec, "Result words"), seq included.
      void'(check_eq(ctl_if.seq, m_kept ? m_seq : 2'd0, "seq"));
      // recording: between exp_start and exp_end; the cycles of the two strobes themselves are
      // not fixed by the specification.
      if (!exp_start && !exp_end) void'(check_eq(ctl_if.recording, m_recording, "recording"));
      if (m_kept) begin
        void'(check_eq(ctl_if.hdr_status, m_khdr.status, "hdr_status"));
        void'(check_eq(ctl_if.hdr_leaf, m_khdr.leaf, "hdr_leaf"));
        void'(check_eq(ctl_if.hdr_weight_sum, m_khdr.weight_sum, "hdr_weight_sum"));
        void'(check_eq(ctl_if.hdr_length, m_khdr.steps, "hdr_length"));
        void'(check_eq(ctl_if.hdr_index, m_khdr.index, "hdr_index"));
      end else begin
        void'(check(
            ctl_if.hdr_status === '0 && ctl_if.hdr_leaf === '0 &&
                    ctl_if.hdr_weight_sum === '0 && ctl_if.hdr_length === '0 &&
                    ctl_if.hdr_index === '0,
            "header fields not 0 with no trace kept"
        ));
      end
      if (m_kept && int'(rd_index) < m_kbuf.size()) begin
        ent = m_kbuf[rd_index];
        void'(check_eq(ctl_if.entry_valid, 1'b1, $sformatf("entry %0d valid", rd_index)));
        void'(check_eq(
            {
              ctl_if.entry_node, ctl_if.entry_x, ctl_if.entry_y, ctl_if.entry_has_y
            },
            ent,
            $sformatf(
                "entry %0d {node, x, y, has_y}", rd_index)
        ));
        if (!ent.has_y) n_no_y++;
      end else begin
        void'(check_eq(
            ctl_if.entry_valid,
            1'b0,
            $sformatf(
                "entry %0d valid beyond the kept length %0d (kept %0d)",
                rd_index,
                m_kbuf.size(),
                m_kept)
        ));
        // cmd_rx's READ_EXT word shows 0 there (spec, "Result words"); the interface carries it.
        void'(check_eq(
            {
              ctl_if.entry_node, ctl_if.entry_x, ctl_if.entry_y, ctl_if.entry_has_y
            },
            '0,
            "entry fields not 0 outside the kept trace"
        ));
        n_reads_invalid++;
      end

      // The edge: the re-arm first, then the recording, then the keep decision.
      mode_now   = m_mode;
      frozen_now = m_frozen;
      if (mode_wr) begin
        mode_now = mode_val;
        frozen_now = 1'b0;
        m_kept = 1'b0;
        if (exp_end) n_rearm_at_end++;
      end
      if (exp_start) m_rec.delete();
      if (step_valid) m_rec.push_back(step);
      keep = 1'b0;
      if (exp_end) begin
        n_offered[mode_now]++;
        case (mode_now)
          M_ALL: keep = 1'b1;
          M_LAST_FAIL: keep = (fin.status != ST_OK);
          M_FIRST_FAIL: keep = (fin.status != ST_OK) && !frozen_now;
          default: keep = 1'b0;
        endcase
      end
      void'(check_eq(evt_if.trace_kept, keep, "trace_kept strobe"));
      if (keep) begin
        m_kbuf = m_rec;
        m_khdr = fin;
        m_kept = 1'b1;
        m_seq  = m_seq + 1'b1;
        if (mode_now == M_FIRST_FAIL) frozen_now = 1'b1;
        n_kept[mode_now]++;
        if (step_valid) n_keep_with_step++;
        if (m_rec.size() == NODES) n_max_len++;
        if (int'(fin.steps) != m_rec.size()) error("bench: verdict steps differ from its steps");
      end
      m_mode   = mode_now;
      m_frozen = frozen_now;
      if (exp_start) begin
        m_recording = 1'b1;
      end
      if (exp_end) begin
        m_recording = 1'b0;
      end
    end
  endtask

  always @(posedge clk) begin : bench_cycle
    model_step();
    walker_step();
    cmd_step();
  end

  // The kept view is combinational on rd_index only; everything else comes from registers.
  int n_probes;
  always @(posedge clk) begin : comb_probe
    logic [63:0] outs_before;
    logic keep_start;
    logic keep_step;
    logic keep_end;
    logic keep_wr;
    if (rst_n) begin
      #2;
      outs_before = 64'({
        ctl_if.kept,
        ctl_if.frozen,
        ctl_if.seq,
        ctl_if.mode_q,
        ctl_if.hdr_status,
        ctl_if.hdr_length,
        ctl_if.entry_valid,
        ctl_if.entry_node,
        ctl_if.entry_has_y
      });
      keep_start = exp_start;
      keep_step = step_valid;
      keep_end = exp_end;
      keep_wr = mode_wr;
      exp_start = !keep_start;
      step_valid = !keep_step;
      exp_end = !keep_end;
      mode_wr = !keep_wr;
      #1;
      if (outs_before !== 64'({ctl_if.kept, ctl_if.frozen, ctl_if.seq, ctl_if.mode_q,
                               ctl_if.hdr_status, ctl_if.hdr_length, ctl_if.entry_valid,
                               ctl_if.entry_node, ctl_if.entry_has_y}))
        error("the kept view follows a walker or mode input in the same cycle");
      exp_start = keep_start;
      step_valid = keep_step;
      exp_end = keep_end;
      mode_wr = keep_wr;
      n_probes++;
    end
  end

  // ---------------------------------------------------------------- directed helpers
  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic set_mode(logic [1:0] mode);
    @(negedge clk);
    req_mode = 1'b1;
    req_mode_val = mode;
    idle(2);
    #1;
  endtask

  task automatic wait_walker();
    int waited;
    waited = 0;
    while ((exp_q.size() > 0 || e_state != E_IDLE || e_wait > 0) && waited < 100_000) begin
      @(posedge clk);
      waited++;
    end
    void'(check(waited < 100_000, "walker model stuck"));
    idle(3);
    #1;
  endtask

  function automatic exp_t make_exp(int n_steps, logic [2:0] status, bit with_last = 1'b0,
                                    bit last_no_y = 1'b0);
    exp_t exp;
    // An experiment never has more than NODES steps.
    if (n_steps > NODES) n_steps = NODES;
    for (int i = 0; i < n_steps; i++) begin
      entry_t ent;
      ent.node = NODE_W'(i % NODES);
      ent.x = X_W'(i + 1);
      ent.has_y = !(last_no_y && i == n_steps - 1);
      ent.y = ent.has_y ? Y_W'(i + 2) : '0;
      exp.steps.push_back(ent);
    end
    exp.verdict.status = status;
    exp.verdict.leaf = VAL_W'(n_steps + 3);
    exp.verdict.weight_sum = SUM_W'(7 * n_steps + 1);
    exp.verdict.steps = STEP_W'(n_steps);
    exp.verdict.index = '0;
    exp.end_with_last = with_last && n_steps > 0;
    return exp;
  endfunction

  task automatic run_exps(exp_t exps[$]);
    foreach (exps[i]) exp_q.push_back(exps[i]);
    wait_walker();
  endtask

  task automatic expect_kept(bit kept, int length, logic [2:0] status, string what);
    void'(check(
        ctl_if.kept === kept, $sformatf("%s: kept %0d, expected %0d", what, ctl_if.kept, kept)
    ));
    if (kept)
      void'(check(
          int'(ctl_if.hdr_length) == length && ctl_if.hdr_status === status,
          $sformatf(
              "%s: kept length %0d status %0d, expected %0d %0d",
              what,
              ctl_if.hdr_length,
              ctl_if.hdr_status,
              length,
              status)
      ));
  endtask

  task automatic apply_reset(int cycles);
    cr.reset(cycles);
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------- tests
  int short_len;
  int long_len;

  task automatic t_reset_state();
    idle(3);
    void'(check(
        ctl_if.mode_q === M_OFF && !ctl_if.kept && !ctl_if.frozen && ctl_if.seq === '0,
        "reset values"
    ));
    // OFF keeps nothing.
    run_exps('{make_exp(3, 3'd1), make_exp(2, ST_OK)});
    expect_kept(1'b0, 0, 0, "OFF");
    // Reset in operation, with a trace kept and an experiment recording.
    set_mode(M_ALL);
    run_exps('{make_exp(long_len, 3'd2)});
    expect_kept(1'b1, long_len, 3'd2, "ALL before reset");
    exp_q.push_back(make_exp(long_len, ST_OK));
    idle(6);
    apply_reset(2);
    exp_q.delete();
    idle(3);
    void'(check(
        ctl_if.mode_q === M_OFF && !ctl_if.kept && !ctl_if.frozen && ctl_if.seq === '0,
        "reset in operation"
    ));
    wait_walker();
  endtask

  task automatic t_modes();
    // ALL: the latest experiment, OK or not.
    set_mode(M_ALL);
    run_exps('{make_exp(2, 3'd1), make_exp(short_len, ST_OK)});
    expect_kept(1'b1, short_len, ST_OK, "ALL keeps the latest");
    // LAST_FAIL: the latest non-OK one; an OK one after it leaves it.
    set_mode(M_LAST_FAIL);
    expect_kept(1'b0, 0, 0, "TRACE_MODE re-arms");
    run_exps('{make_exp(1, 3'd4), make_exp(long_len, 3'd3, 1'b0, 1'b1), make_exp(2, ST_OK)});
    expect_kept(1'b1, long_len, 3'd3, "LAST_FAIL keeps the latest failure");
    run_exps('{make_exp(0, 3'd4)});
    expect_kept(1'b1, 0, 3'd4, "LAST_FAIL: a failure with no step");
    // FIRST_FAIL: the first non-OK one after arming, frozen until re-armed.
    set_mode(M_FIRST_FAIL);
    run_exps('{make_exp(2, ST_OK), make_exp(short_len, 3'd6, 1'b1, 1'b1), make_exp(long_len, 3'd1),
             make_exp(1, ST_OK)});
    expect_kept(1'b1, short_len, 3'd6, "FIRST_FAIL keeps the first failure");
    void'(check(ctl_if.frozen === 1'b1, "FIRST_FAIL not frozen"));
    set_mode(M_FIRST_FAIL);
    void'(check(!ctl_if.frozen && !ctl_if.kept, "re-arm clears frozen and kept"));
    run_exps('{make_exp(long_len, 3'd2)});
    expect_kept(1'b1, long_len, 3'd2, "FIRST_FAIL after re-arm");
    // OFF after a trace was kept: re-armed, nothing kept.
    set_mode(M_OFF);
    run_exps('{make_exp(2, 3'd1)});
    expect_kept(1'b0, 0, 0, "OFF after a kept trace");
    $display("kept per mode %p of %p offered", n_kept, n_offered);
  endtask

  task automatic t_steps();
    // The last step in the exp_end cycle, steps without response, NODES steps, no step.
    set_mode(M_ALL);
    for (int i = 0; i < 6; i++) begin
      int n;
      n = (i == 0) ? NODES : ((i == 1) ? 0 : rnd(1, NODES));
      run_exps('{make_exp(n, (i % 2 == 0) ? 3'd3 : ST_OK, i % 3 != 0, i % 2 == 0)});
      // Read every entry, and the ones beyond the length.
      random_index = 1'b0;
      for (int idx = 0; idx < NODES; idx++) begin
        @(negedge clk);
        rd_index_hold = NODE_W'(idx);
        idle(2);
      end
      random_index = 1'b1;
    end
    void'(check(n_keep_with_step > 0, "no keep with the last step in its exp_end cycle"));
    void'(check(n_max_len > 0, "no trace of NODES steps"));
  endtask

  task automatic t_pingpong();
    // A long trace kept, then a short one, then long experiments recorded beside it: the view
    // is the kept trace in every cycle (model check), entries beyond the short length invalid.
    set_mode(M_LAST_FAIL);
    run_exps('{make_exp(long_len, 3'd1)});
    run_exps('{make_exp(short_len, 3'd2)});
    expect_kept(1'b1, short_len, 3'd2, "short trace after a long one");
    step_gap_max = 6;
    run_exps('{make_exp(NODES, ST_OK), make_exp(long_len, ST_OK), make_exp(NODES, ST_OK)});
    expect_kept(1'b1, short_len, 3'd2, "OK experiments recorded beside the kept trace");
    set_mode(M_ALL);
    run_exps('{make_exp(long_len, ST_OK), make_exp(short_len, ST_OK)});
    expect_kept(1'b1, short_len, ST_OK, "ALL, long then short");
  endtask

  task automatic t_rearm_at_end();
    int rearms_before;
    // TRACE_MODE in the cycle of an exp_end: the re-arm first, the new mode judges.
    set_mode(M_FIRST_FAIL);
    run_exps('{make_exp(2, 3'd1)});
    void'(check(ctl_if.frozen === 1'b1, "frozen"));
    rearms_before = n_rearm_at_end;
    req_mode_at_end = 1'b1;
    req_mode_at_end_val = M_FIRST_FAIL;
    run_exps('{make_exp(short_len, 3'd2)});
    expect_kept(1'b1, short_len, 3'd2, "re-arm at a failing exp_end, FIRST_FAIL: kept");
    void'(check(ctl_if.frozen === 1'b1, "frozen again"));
    req_mode_at_end = 1'b1;
    req_mode_at_end_val = M_OFF;
    run_exps('{make_exp(3, 3'd1)});
    expect_kept(1'b0, 0, 0, "re-arm to OFF at an exp_end");
    req_mode_at_end = 1'b1;
    req_mode_at_end_val = M_ALL;
    run_exps('{make_exp(long_len, ST_OK, 1'b1)});
    expect_kept(1'b1, long_len, ST_OK, "re-arm to ALL at an OK exp_end with its last step");
    req_mode_at_end = 1'b1;
    req_mode_at_end_val = M_LAST_FAIL;
    run_exps('{make_exp(2, ST_OK)});
    expect_kept(1'b0, 0, 0, "re-arm to LAST_FAIL at an OK exp_end");
    void'(check(n_rearm_at_end == rearms_before + 4, "bench timing: re-arm in the exp_end cycle"));
  endtask

  task automatic t_seq();
    // seq counts the traces kept modulo 4; a re-arm keeps it, reset clears it.
    set_mode(M_ALL);
    for (int i = 0; i < 9; i++) begin
      run_exps('{make_exp(1 + i % 3, 3'(i % 2))});
      void'(check(ctl_if.seq === 2'(i + 1), $sformatf("seq after %0d traces", i + 1)));
      if (i % 4 == 2) set_mode(M_ALL);
    end
    set_mode(M_OFF);
    set_mode(M_ALL);
    run_exps('{make_exp(1, ST_OK)});
    void'(check(ctl_if.seq === 2'(10), "seq cleared by a re-arm"));
    apply_reset(2);
    #1;
    void'(check(ctl_if.seq === '0, "seq after reset"));
  endtask

  task automatic t_random(int cycles);
    random_exps = 1'b1;
    for (int round = 0; round < 8; round++) begin
      fail_pct = rnd(0, 80);
      step_gap_max = rnd(2, 5);
      end_with_last_pct = rnd(0, 70);
      mode_wr_pm = rnd(0, 20);
      max_steps = (rnd(0, 1) == 1) ? NODES : rnd(0, NODES);
      idle(cycles / 8);
      if (round % 3 == 1) begin
        random_exps = 1'b0;
        apply_reset(rnd(1, 4));
        random_exps = 1'b1;
      end
    end
    random_exps = 1'b0;
    mode_wr_pm  = 0;
    wait_walker();
    $display("kept per mode %p of %p offered; with the last step %0d, re-arm at an end %0d",
             n_kept, n_offered, n_keep_with_step, n_rearm_at_end);
    $display("entries without response read %0d, reads beyond the length %0d, full traces %0d",
             n_no_y, n_reads_invalid, n_max_len);
    for (int m = 1; m < 4; m++)
      void'(check(n_kept[m] > 0, $sformatf("mode %0d never kept a trace", m)));
    void'(check(n_rearm_at_end > 0, "no re-arm at an exp_end"));
  endtask

  // ---------------------------------------------------------------- main
  initial begin
    int cycles;
    exp_start = 1'b0;
    step_valid = 1'b0;
    exp_end = 1'b0;
    mode_wr = 1'b0;
    mode_val = '0;
    rd_index = '0;
    fail_pct = 30;
    step_gap_max = 3;
    end_with_last_pct = 0;
    mode_wr_pm = 0;
    random_exps = 1'b0;
    random_index = 1'b1;
    rd_index_hold = '0;
    max_steps = NODES;
    req_mode = 1'b0;
    req_mode_at_end = 1'b0;
    n_probes = 0;
    short_len = (NODES > 3) ? 3 : 1;
    long_len = NODES - 1;
    if (!$value$plusargs("test=%s", test_name)) fatal_error("no +test=<name>");
    test_start(test_name);
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    cr.wait_cycles(4);
    cr.rst_n = 1'b1;
    @(posedge clk);
    case (test_name)
      "reset_state": t_reset_state();
      "modes": t_modes();
      "steps": t_steps();
      "pingpong": t_pingpong();
      "rearm_at_end": t_rearm_at_end();
      "seq": t_seq();
      "random": t_random(cycles);
      default: fatal_error($sformatf("unknown test %s", test_name));
    endcase
    idle(4);
    $display("%0d same-cycle independence probes", n_probes);
    test_finish(20);
  end
endmodule

// tb_ls_capture: unit bench of ls_capture with its window wrapper ls_window. Three instances,
// at CAPTURE_TIMEOUT = the bench parameter, 1 and 65535, see the same tap and strobes; a
// reference model per instance, written from doc/lin_solve.rst ("ls_capture", "Timing"),
// predicts the end strobe, its fields and every sample read back on both window ports.
module tb_ls_capture #(
    parameter int N = 8,
    parameter int M = 4,
    parameter int L = 2,
    parameter int T_MAX = 16,
    parameter int CAPTURE_TIMEOUT = 1024
);
  import tb_unit_pkg::*;
  import lin_solve_pkg::*;

  localparam int WATCHDOG_CYC = 4_000_000;
  localparam int NDUT = 3;
  localparam int TIMEOUT_MAX = 65535;
  localparam int TIMEOUT_OF[NDUT] = '{CAPTURE_TIMEOUT, 1, TIMEOUT_MAX};

  // ---------------------------------------------------------------- clock, reset, units
  tb_clk_rst_if #(.WATCHDOG_CYC(WATCHDOG_CYC)) cr ();
  logic clk;
  logic rst_n;
  assign clk   = cr.clk;
  assign rst_n = cr.rst_n;

  logic lin_valid;
  logic [L-1:0] lin_u;
  logic [M-1:0] lin_y;
  logic [SAMPLE_W-1:0] gen_index;
  logic [SAMPLE_W-1:0] cmd_index;

  // The strobes go to every instance: the capture modport only reads them.
  ls_ctl_if ctl ();

  logic done_w[NDUT];
  logic [ST_W-1:0] status_w[NDUT];
  logic [LEN_W-1:0] taken_w[NDUT];
  logic [LEN_W-1:0] length_w[NDUT];
  logic [L-1:0] gen_u_w[NDUT];
  logic [M-1:0] gen_y_w[NDUT];
  logic [L-1:0] cmd_u_w[NDUT];
  logic [M-1:0] cmd_y_w[NDUT];

  for (genvar g = 0; g < NDUT; g++) begin : g_dut
    ls_cap_if cap ();
    ls_win_if #(
        .M(M),
        .L(L)
    ) gen_rd ();
    ls_win_if #(
        .M(M),
        .L(L)
    ) cmd_rd ();

    ls_capture #(
        .M(M),
        .L(L),
        .T_MAX(T_MAX),
        .CAPTURE_TIMEOUT(TIMEOUT_OF[g])
    ) dut (
        .clk(clk),
        .rst_n(rst_n),
        .lin_valid(lin_valid),
        .lin_u(lin_u),
        .lin_y(lin_y),
        .ctl(ctl.capture),
        .cap(cap.capture),
        .gen_rd(gen_rd.store),
        .cmd_rd(cmd_rd.store)
    );

    assign gen_rd.rd_index = gen_index;
    assign cmd_rd.rd_index = cmd_index;
    assign done_w[g] = cap.done;
    assign status_w[g] = cap.status;
    assign taken_w[g] = cap.taken;
    assign length_w[g] = cap.length;
    assign gen_u_w[g] = gen_rd.rd_u;
    assign gen_y_w[g] = gen_rd.rd_y;
    assign cmd_u_w[g] = cmd_rd.rd_u;
    assign cmd_y_w[g] = cmd_rd.rd_y;
  end

  function automatic int rnd(int lo, int hi);
    return $urandom_range(hi, lo);
  endfunction

  function automatic bit chance(int percent);
    return rnd(0, 99) < percent;
  endfunction

  // ---------------------------------------------------------------- reference model
  bit m_running[NDUT];
  int m_taken[NDUT];
  int m_length[NDUT];
  int m_gap[NDUT];
  bit m_done_due[NDUT];  // the end strobe is due in the next cycle
  bit m_held[NDUT];  // status, taken and length hold their end values
  logic [ST_W-1:0] m_status[NDUT];
  bit m_window[NDUT];  // the last capture since reset ended CAPTURED: its samples read back
  logic [L-1:0] m_u[NDUT][T_MAX];
  logic [M-1:0] m_y[NDUT][T_MAX];
  bit model_on;

  int n_end[NDUT][8];  // ends by status
  int n_edge_take[NDUT];  // samples taken after exactly CAPTURE_TIMEOUT-1 empty cycles
  int n_edge_timeout[NDUT];  // timeouts (CAPTURE_TIMEOUT empty cycles)
  int n_start_timeout[NDUT];  // timeouts with no sample at all
  int n_len_one;  // CAPTURED with T = 1
  int n_len_max;  // CAPTURED with T = T_MAX
  int n_abort_last;  // ABORT in the cycle of the T-th sample
  int n_abort_first;  // ABORT in the first capture cycle
  int n_idle_abort;
  int n_late_sample;  // samples after the end of a capture, ignored
  int n_reads;
  int n_reset_running;
  int n_reset_done;

  function automatic void model_reset();
    for (int g = 0; g < NDUT; g++) begin
      m_running[g] = 1'b0;
      m_done_due[g] = 1'b0;
      m_held[g] = 1'b0;
      m_window[g] = 1'b0;
    end
  endfunction

  function automatic void finish_capture(int g, logic [ST_W-1:0] status);
    m_running[g] = 1'b0;
    m_done_due[g] = 1'b1;
    m_status[g] = status;
    m_held[g] = 1'b1;
    m_window[g] = status == ST_CAPTURED;
    n_end[g][status]++;
    if (status == ST_CAPTURED && m_length[g] == 1) n_len_one++;
    if (status == ST_CAPTURED && m_length[g] == T_MAX) n_len_max++;
  endfunction

  task automatic check_unit(int g);
    string who;
    who = $sformatf("[CAPTURE_TIMEOUT=%0d] ", TIMEOUT_OF[g]);
    void'(check_known(64'(done_w[g]), {who, "cap.done"}));
    void'(check_eq(64'(done_w[g]), 64'(m_done_due[g]), {who, "cap.done"}));
    if (m_held[g]) begin
      void'(check_eq(64'(status_w[g]), 64'(m_status[g]), {who, "cap.status"}));
      void'(check_eq(64'(taken_w[g]), 64'(m_taken[g]), {who, "cap.taken"}));
      void'(check_eq(64'(length_w[g]), 64'(m_length[g]), {who, "cap.length"}));
    end
    // Both read ports, combinational: the sample at the index in this cycle.
    if (m_window[g]) begin
      if (int'(gen_index) < m_length[g]) begin
        void'(check_eq(
            64'(gen_u_w[g]),
            64'(m_u[g][gen_index]),
            $sformatf(
                "%sgen_rd u of sample %0d", who, gen_index)
        ));
        void'(check_eq(
            64'(gen_y_w[g]),
            64'(m_y[g][gen_index]),
            $sformatf(
                "%sgen_rd y of sample %0d", who, gen_index)
        ));
        n_reads++;
      end
      if (int'(cmd_index) < m_length[g]) begin
        void'(check_eq(
            64'(cmd_u_w[g]),
            64'(m_u[g][cmd_index]),
            $sformatf(
                "%scmd_rd u of sample %0d", who, cmd_index)
        ));
        void'(check_eq(
            64'(cmd_y_w[g]),
            64'(m_y[g][cmd_index]),
            $sformatf(
                "%scmd_rd y of sample %0d", who, cmd_index)
        ));
        n_reads++;
      end
    end
  endtask

  // One capture cycle of "ls_capture": ABORT first, then a sample, then the gap count.
  function automatic void step_unit(int g);
    m_done_due[g] = 1'b0;
    if (m_running[g]) begin
      if (ctl.op_abort) begin
        if (lin_valid && m_taken[g] == m_length[g] - 1) n_abort_last++;
        finish_capture(g, ST_ABORTED);
      end else if (lin_valid) begin
        if (m_gap[g] == TIMEOUT_OF[g] - 1 && m_taken[g] > 0) n_edge_take[g]++;
        m_u[g][m_taken[g]] = lin_u;
        m_y[g][m_taken[g]] = lin_y;
        m_taken[g]++;
        m_gap[g] = 0;
        if (m_taken[g] == m_length[g]) finish_capture(g, ST_CAPTURED);
      end else begin
        m_gap[g]++;
        if (m_gap[g] == TIMEOUT_OF[g]) begin
          n_edge_timeout[g]++;
          if (m_taken[g] == 0) n_start_timeout[g]++;
          finish_capture(g, ST_TIMEOUT);
        end
      end
    end else if (lin_valid && m_held[g]) n_late_sample++;
    // The capture runs from the cycle after cap_start.
    if (ctl.cap_start) begin
      m_running[g] = 1'b1;
      m_taken[g] = 0;
      m_gap[g] = 0;
      m_length[g] = int'(ctl.cap_len);
      m_held[g] = 1'b0;
      m_window[g] = 1'b0;
    end
  endfunction

  logic rst_prev;
  always @(posedge clk) begin : monitor
    if (!rst_n) begin
      if (model_on && rst_prev) begin
        if (m_running[0] || m_running[1] || m_running[2]) n_reset_running++;
        if (m_done_due[0] || m_done_due[1] || m_done_due[2]) n_reset_done++;
      end
      model_reset();
      model_on = 1'b1;
    end else if (model_on) begin
      if (ctl.op_abort && !m_running[0] && !m_running[1] && !m_running[2]) n_idle_abort++;
      if (ctl.op_abort && m_running[0] && m_taken[0] == 0 && m_gap[0] == 0) n_abort_first++;
      for (int g = 0; g < NDUT; g++) begin
        check_unit(g);
        step_unit(g);
      end
    end
    rst_prev = rst_n;
  end

  function automatic bit all_idle();
    return !m_running[0] && !m_running[1] && !m_running[2];
  endfunction

  // ---------------------------------------------------------------- drivers
  // The tap: one call per cycle, from the falling edge. Between samples lin_u and lin_y carry
  // junk that must not be stored.
  task automatic tick(bit valid);
    @(negedge clk);
    lin_valid = valid;
    lin_u = L'($urandom);
    lin_y = M'($urandom);
    ctl.cap_start = 1'b0;
    ctl.op_abort = 1'b0;
  endtask

  task automatic gap(int cycles);
    repeat (cycles) tick(1'b0);
  endtask

  // Read indexes: a consumer that walks the window in order (each sample held for 1 to M
  // cycles, as ls_eqgen reads it) on gen_rd, random indexes on cmd_rd.
  int walk_hold;
  always @(negedge clk) begin : readers
    if (m_window[0] || m_window[1] || m_window[2]) begin
      int length;
      length = m_window[0] ? m_length[0] : (m_window[1] ? m_length[1] : m_length[2]);
      if (walk_hold == 0) begin
        gen_index = (int'(gen_index) + 1 >= length) ? '0 : gen_index + 1'b1;
        walk_hold = rnd(0, M - 1);
      end else walk_hold--;
    end else begin
      gen_index = '0;
      walk_hold = 0;
    end
    cmd_index = chance(90) ? SAMPLE_W'(rnd(0, T_MAX - 1)) : SAMPLE_W'($urandom);
  end

  // A new capture; the tap in the cap_start cycle is not part of the window.
  task automatic start(int length);
    @(negedge clk);
    lin_valid = chance(50);
    lin_u = L'($urandom);
    lin_y = M'($urandom);
    ctl.cap_start = 1'b1;
    ctl.cap_len = LEN_W'(length);
    ctl.op_abort = 1'b0;
  endtask

  task automatic abort_strobe(bit valid);
    @(negedge clk);
    lin_valid = valid;
    lin_u = L'($urandom);
    lin_y = M'($urandom);
    ctl.cap_start = 1'b0;
    ctl.op_abort = 1'b1;
  endtask

  // Ends what still runs: samples at full rate, or an ABORT; then the cycles ls_cmd and
  // ls_report take before the next CAPTURE can start (the end strobe, the word, busy low).
  task automatic finish_all();
    int guard;
    guard = 0;
    while (!all_idle()) begin
      if (chance(20)) abort_strobe(chance(50));
      else tick(1'b1);
      guard++;
      if (guard > T_MAX + 2) fatal_error("bench: a capture did not end at full rate");
    end
    repeat (rnd(2, 5)) tick(chance(30));
  endtask

  // Samples with random gaps; gap_max bounds each gap.
  task automatic samples(int count, int gap_pct, int gap_max);
    for (int k = 0; k < count; k++) begin
      if (chance(gap_pct)) gap(rnd(1, gap_max));
      tick(1'b1);
    end
  endtask

  // ---------------------------------------------------------------- tests
  task automatic test_full_rate(int count);
    for (int k = 0; k < count; k++) begin
      int length;
      length = (k == 0) ? 1 : ((k == 1) ? T_MAX : rnd(1, T_MAX));
      start(length);
      samples(length, 0, 0);
      // The window read back while the tap runs on: samples after the end are ignored.
      samples(rnd(0, 3 * T_MAX), 0, 0);
      finish_all();
    end
  endtask

  task automatic test_gaps(int count, int gap_pct, int gap_max);
    for (int k = 0; k < count; k++) begin
      int length;
      length = (k == 0) ? 1 : ((k == 1) ? T_MAX : rnd(1, T_MAX));
      start(length);
      if (chance(50)) gap(rnd(1, gap_max));
      samples(length, gap_pct, gap_max);
      samples(rnd(0, 8), gap_pct, gap_max);
      finish_all();
    end
  endtask

  // Each instance's boundary: CAPTURE_TIMEOUT-1 empty cycles then a sample (taken), and
  // CAPTURE_TIMEOUT empty cycles (TIMEOUT), after a sample and from the start of a capture.
  task automatic test_timeout_edges();
    for (int g = 0; g < NDUT; g++) begin
      int limit;
      limit = TIMEOUT_OF[g];
      // From the start: limit-1 empty cycles, then the first sample.
      start(T_MAX);
      gap(limit - 1);
      tick(1'b1);
      // After a sample: limit-1 empty cycles, then a sample; twice.
      gap(limit - 1);
      tick(1'b1);
      gap(limit - 1);
      tick(1'b1);
      // After a sample: limit empty cycles end it (3 of T_MAX >= 4 samples taken).
      gap(limit);
      gap(2);
      finish_all();
      // From the start: limit empty cycles, no sample.
      start(rnd(1, T_MAX));
      gap(limit);
      gap(2);
      finish_all();
      // Full window with the last sample after limit-1 empty cycles.
      start(2);
      tick(1'b1);
      gap(limit - 1);
      tick(1'b1);
      gap(2);
      finish_all();
    end
    for (int g = 0; g < NDUT; g++) begin
      if (TIMEOUT_OF[g] > 1 && n_edge_take[g] == 0)
        error($sformatf(
              "no sample taken at CAPTURE_TIMEOUT-1 for CAPTURE_TIMEOUT=%0d", TIMEOUT_OF[g]));
      if (n_start_timeout[g] == 0 || n_edge_timeout[g] == n_start_timeout[g])
        error($sformatf(
              "no timeout after a sample or from the start for CAPTURE_TIMEOUT=%0d", TIMEOUT_OF[g]
              ));
    end
  endtask

  // ABORT: in the first capture cycle, in the middle, in the cycle of the T-th sample (with and
  // without the sample), in a gap, and with nothing running (ignored).
  task automatic test_abort(int count);
    for (int k = 0; k < count; k++) begin
      int length;
      int first_part;
      length = rnd(1, T_MAX);
      abort_strobe(chance(50));  // nothing to end
      repeat (rnd(1, 3)) tick(1'b0);
      start(length);
      case (k % 5)
        0: abort_strobe(chance(50));
        1: begin
          samples(length - 1, 0, 0);
          abort_strobe(1'b1);
        end
        2: begin
          samples(length - 1, 0, 0);
          abort_strobe(1'b0);
        end
        3: begin
          first_part = rnd(0, length - 1);
          samples(first_part, 30, 4);
          gap(rnd(1, 5));
          abort_strobe(1'b0);
        end
        default: begin
          first_part = rnd(0, length - 1);
          samples(first_part, 20, 3);
          abort_strobe(chance(50));
        end
      endcase
      samples(rnd(0, 4), 30, 3);
      finish_all();
      // A capture after an aborted one starts clean.
      start(rnd(1, T_MAX));
      samples(T_MAX, 20, 3);
      finish_all();
    end
    if (n_abort_last == 0 || n_abort_first == 0 || n_idle_abort == 0)
      error("ABORT not seen in the first cycle, at the last sample and idle");
  endtask

  // Reset in operation: mid-capture, with the end strobe due, with a window held; the next
  // capture after it.
  task automatic test_reset(int count);
    for (int k = 0; k < count; k++) begin
      int length;
      length = rnd(1, T_MAX);
      start(length);
      case (k % 3)
        0: samples(rnd(0, length - 1), 30, 4);
        1: samples(length, 0, 0);
        default: begin
          samples(length, 20, 3);
          gap(rnd(0, 4));
        end
      endcase
      @(negedge clk);
      cr.rst_n  = 1'b0;
      lin_valid = chance(50);
      repeat (rnd(1, 3)) tick(chance(50));
      cr.rst_n = 1'b1;
      // No end strobe after a reset; the tap is ignored until the next capture.
      samples(rnd(0, 5), 30, 3);
      start(rnd(1, T_MAX));
      samples(T_MAX, 20, 3);
      finish_all();
    end
    if (n_reset_running == 0 || n_reset_done == 0)
      error("no reset mid-capture or with the end strobe due");
  endtask

  task automatic test_random(int count);
    for (int k = 0; k < count; k++) begin
      int length;
      int pick;
      length = rnd(1, T_MAX);
      pick   = rnd(0, 99);
      start(length);
      if (pick < 15) abort_strobe(chance(50));
      else if (pick < 25) begin
        samples(rnd(0, length - 1), 30, 5);
        abort_strobe(chance(50));
      end else if (pick < 35) gap(rnd(0, 3) + (chance(50) ? CAPTURE_TIMEOUT - 1 : CAPTURE_TIMEOUT));
      else samples(length, rnd(0, 60), rnd(1, 8));
      samples(rnd(0, 6), 40, 6);
      finish_all();
    end
  endtask

  // ---------------------------------------------------------------- main
  string name;
  int count;
  initial begin
    lin_valid = 1'b0;
    lin_u = '0;
    lin_y = '0;
    ctl.cap_start = 1'b0;
    ctl.cap_len = LEN_W'($urandom);
    ctl.op_abort = 1'b0;
    ctl.solve_start = 1'b0;
    ctl.op_done = 1'b0;
    gen_index = '0;
    cmd_index = '0;
    walk_hold = 0;
    model_on = 1'b0;
    if (!$value$plusargs("test=%s", name)) name = "random";
    if (!$value$plusargs("count=%d", count)) count = 200;
    test_start({"ls_capture ", name});
    cr.reset(3);
    gap(2);
    case (name)
      "full_rate": test_full_rate(count);
      "gaps": test_gaps(count, 40, 6);
      "long_gaps": test_gaps(count, 20, 60);
      "timeout_edges": test_timeout_edges();
      "abort": test_abort(count);
      "reset": test_reset(count);
      "random": test_random(count);
      default: fatal_error($sformatf("unknown test '%s'", name));
    endcase
    finish_all();
    gap(4);
    for (int g = 0; g < NDUT; g++)
    $display(
        "CAPTURE_TIMEOUT=%0d: CAPTURED %0d, TIMEOUT %0d, ABORTED %0d; %0d samples taken at the timeout boundary",
        TIMEOUT_OF[g],
        n_end[g][ST_CAPTURED],
        n_end[g][ST_TIMEOUT],
        n_end[g][ST_ABORTED],
        n_edge_take[g]
    );
    $display(
        "%0d window reads checked; CAPTURED T=1 %0d, T=T_MAX %0d; %0d samples after an end; %0d resets mid-capture",
        n_reads, n_len_one, n_len_max, n_late_sample, n_reset_running);
    if (name == "full_rate" || name == "gaps" || name == "long_gaps") begin
      if (n_len_one == 0 || n_len_max == 0) error("no CAPTURED window of T = 1 and of T = T_MAX");
      if (n_reads == 0) error("no window read checked");
    end
    test_finish(1000);
  end
endmodule

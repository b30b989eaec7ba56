// tb_res_tx: unit bench of res_tx. Three bench sources and a result sink with random or directed
// valid/ready; a model of the round-robin arbiter (last grant at lin_chk after reset) and the
// two-entry buffer (doc/spec.rst, "res_tx") predicts every grant and every result word.
module tb_res_tx;
  import tb_unit_pkg::*;

  localparam int NSRC = 3;
  localparam int DEPTH = 2;
  localparam int LAST_AFTER_RESET = 2;  // spec: after reset the last grant points at lin_chk
  localparam int WATCHDOG_CYC = 1_000_000;

  // ---------------------------------------------------------------- clock, reset, DUT
  tb_clk_rst_if #(.WATCHDOG_CYC(WATCHDOG_CYC)) cr ();
  logic clk;
  logic rst_n;
  assign clk   = cr.clk;
  assign rst_n = cr.rst_n;

  word_stream_if cmd_if ();
  word_stream_if walk_if ();
  word_stream_if lin_if ();
  logic res_valid;
  logic res_ready;
  logic [31:0] res_data;

  res_tx dut (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_src(cmd_if.dst),
      .walk_src(walk_if.dst),
      .lin_src(lin_if.dst),
      .res_valid(res_valid),
      .res_ready(res_ready),
      .res_data(res_data)
  );

  logic s_valid[NSRC];
  logic [31:0] s_data[NSRC];
  logic s_ready[NSRC];
  assign cmd_if.valid = s_valid[0];
  assign cmd_if.data = s_data[0];
  assign walk_if.valid = s_valid[1];
  assign walk_if.data = s_data[1];
  assign lin_if.valid = s_valid[2];
  assign lin_if.data = s_data[2];
  assign s_ready[0] = cmd_if.ready;
  assign s_ready[1] = walk_if.ready;
  assign s_ready[2] = lin_if.ready;

  function automatic int unsigned rnd(int unsigned lo, int unsigned hi);
    return $urandom_range(hi, lo);
  endfunction

  // ---------------------------------------------------------------- sources and sink
  int src_pct[NSRC];  // probability a source with words raises valid in a cycle_now
  bit src_gen[NSRC];  // the source always has words to send
  int res_pct;  // probability res_ready is high
  logic [31:0] src_q[NSRC][$];
  int src_seq[NSRC];
  int n_sent[NSRC];

  function automatic logic [31:0] new_word(int src);
    src_seq[src]++;
    return {2'(src), 14'(src_seq[src]), 16'($urandom())};
  endfunction

  always @(posedge clk) begin : sources
    for (int i = 0; i < NSRC; i++) begin
      logic v;
      v = s_valid[i];
      if (!rst_n) begin
        v = 1'b0;
      end else if (v && s_ready[i]) begin
        void'(src_q[i].pop_front());
        n_sent[i]++;
        v = 1'b0;
      end
      if (src_gen[i] && src_q[i].size() < 2) src_q[i].push_back(new_word(i));
      if (rst_n && !v && src_q[i].size() > 0 && rnd(0, 99) < src_pct[i]) v = 1'b1;
      s_valid[i] <= v;
      s_data[i]  <= v ? src_q[i][0] : $urandom();
    end
  end

  always @(posedge clk) res_ready <= (rnd(0, 99) < res_pct);

  // A source's ready must not follow res_ready within the cycle_now, and res_valid/res_data come
  // from registers: flip res_ready between the edges and look again.
  bit probe_on;
  int n_probes;
  always @(posedge clk) begin : comb_probe
    logic r0[NSRC];
    logic r1[NSRC];
    logic v0;
    logic [31:0] d0;
    logic keep;
    if (probe_on && rst_n) begin
      #2;
      r0 = s_ready;
      v0 = res_valid;
      d0 = res_data;
      keep = res_ready;
      res_ready = !keep;
      #1;
      r1 = s_ready;
      if (r0[0] !== r1[0] || r0[1] !== r1[1] || r0[2] !== r1[2])
        error($sformatf("a source's ready changed with res_ready in the same cycle_now"));
      if (res_valid !== v0 || res_data !== d0)
        error($sformatf("res_valid/res_data changed with res_ready in the same cycle_now"));
      res_ready = keep;
      n_probes++;
    end
  end

  // ---------------------------------------------------------------- reference model
  logic [31:0] exp_q[$];  // words in the buffer, oldest first
  int last_grant;
  logic rst_prev;
  bit seen_reset;
  int n_in[NSRC];
  int n_out;
  int n_lost;
  int grant_log[$];
  int res_src_log[$];  // source of every word taken on res
  int last_seq_out[NSRC];
  bit reset_since_out[NSRC];
  int wait_grants[NSRC];  // grants to others while this source waited
  int max_wait[NSRC];
  int busy_cycles;  // cycles with a word in the buffer
  int out_cycles;  // cycles with a transfer on res

  always @(posedge clk) begin : monitor
    int expected;
    int taken;
    int n_taken;
    if (!rst_n) begin
      if (seen_reset && !rst_prev && res_valid) error($sformatf("res_valid high in reset"));
      seen_reset = 1'b1;
      n_lost += exp_q.size();
      exp_q.delete();
      last_grant = LAST_AFTER_RESET;
      for (int i = 0; i < NSRC; i++) reset_since_out[i] = 1'b1;
      for (int i = 0; i < NSRC; i++) wait_grants[i] = 0;
    end else if (seen_reset) begin
      void'(check_known({res_valid, s_ready[0], s_ready[1], s_ready[2]}, "res_valid or a ready"));
      // Output side: registered, valid whenever the buffer holds a word, oldest word first.
      void'(check(
          res_valid === (exp_q.size() > 0),
          $sformatf(
              "res_valid %0d with %0d words buffered", res_valid, exp_q.size())
      ));
      if (res_valid) void'(check_eq(res_data, exp_q[0], "res_data"));
      if (exp_q.size() > 0) busy_cycles++;
      // Input side: with room, exactly one word from the next requesting source after the last
      // grant; without room, none.
      expected = -1;
      for (int step = 1; step <= NSRC; step++) begin
        int src;
        src = (last_grant + step) % NSRC;
        if (expected < 0 && s_valid[src]) expected = src;
      end
      n_taken = 0;
      taken   = -1;
      for (int i = 0; i < NSRC; i++) begin
        if (s_valid[i] && s_ready[i]) begin
          n_taken++;
          taken = i;
        end
      end
      if (n_taken > 1) error($sformatf("%0d words taken in one cycle_now", n_taken));
      if (exp_q.size() >= DEPTH && n_taken != 0)
        error($sformatf("word taken from source %0d with the buffer full", taken));
      if (exp_q.size() < DEPTH && expected >= 0 && n_taken == 0)
        error($sformatf("buffer has room and source %0d requests, nothing taken", expected));
      if (n_taken == 1 && taken != expected)
        error($sformatf(
              "grant to source %0d, round-robin after %0d gives %0d", taken, last_grant, expected));
      if (res_valid && res_ready) begin
        int src;
        int seq_no;
        void'(exp_q.pop_front());
        n_out++;
        out_cycles++;
        // Per source: no word lost, duplicated or reordered (only a reset may drop words).
        src = res_data[31:30];
        seq_no = res_data[29:16];
        if (src < NSRC) begin
          if (seq_no <= last_seq_out[src] ||
              (!reset_since_out[src] && seq_no != last_seq_out[src] + 1))
            error($sformatf("source %0d: word %0d after word %0d", src, seq_no, last_seq_out[src]));
          last_seq_out[src] = seq_no;
          reset_since_out[src] = 1'b0;
        end
        res_src_log.push_back(src);
        void'(check(1'b1, "word out"));
      end
      if (n_taken == 1) begin
        exp_q.push_back(s_data[taken]);
        n_in[taken]++;
        for (int i = 0; i < NSRC; i++) begin
          if (i != taken && s_valid[i]) begin
            wait_grants[i]++;
            if (wait_grants[i] > max_wait[i]) max_wait[i] = wait_grants[i];
            if (wait_grants[i] > NSRC - 1)
              error($sformatf("source %0d passed over %0d times", i, wait_grants[i]));
          end
        end
        wait_grants[taken] = 0;
        last_grant = taken;
        if (grant_log.size() < 64) grant_log.push_back(taken);
      end
    end
    rst_prev = rst_n;
  end

  // ---------------------------------------------------------------- test tasks
  task automatic apply_reset(int cycles);
    $display("[%0d] reset for %0d cycles", cycle_now + 1, cycles);
    $fflush();
    cr.reset(cycles);
    @(posedge clk);
  endtask

  task automatic set_sources(int pct, bit gen);
    for (int i = 0; i < NSRC; i++) begin
      src_pct[i] = pct;
      src_gen[i] = gen;
    end
  endtask

  task automatic drain();
    set_sources(100, 1'b0);
    res_pct = 100;
    while (src_q[0].size() + src_q[1].size() + src_q[2].size() > 0 || exp_q.size() > 0)
      @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic clear_log();
    grant_log.delete();
  endtask

  // ---------------------------------------------------------------- tests
  task automatic t_reset_state();
    repeat (20) @(posedge clk);
    if (res_valid) error($sformatf("res_valid with no source"));
    src_q[1].push_back(32'h1234_5678);
    src_pct[1] = 100;
    repeat (5) @(posedge clk);
    if (n_out != 1) error($sformatf("one word in, %0d out", n_out));
  endtask

  task automatic t_fairness();
    int start_out;
    set_sources(100, 1'b1);
    res_pct = 100;
    repeat (10) @(posedge clk);
    clear_log();
    start_out = n_out;
    repeat (600) @(posedge clk);
    $display("grants with all three requesting: %p", grant_log);
    for (int i = 1; i < grant_log.size(); i++)
      if (grant_log[i] != (grant_log[i-1] + 1) % NSRC)
        error($sformatf("grants do not rotate 0,1,2"));
    $display("words out in 600 cycles: %0d (per source %0d %0d %0d)", n_out - start_out, n_in[0],
             n_in[1], n_in[2]);
    if (n_out - start_out < 599)
      error($sformatf("not one word per cycle_now with all sources requesting"));
    // One source always requesting, the others at random: still nobody waits past two grants.
    src_pct[1] = 30;
    src_pct[2] = 60;
    repeat (3000) @(posedge clk);
    res_pct = 70;
    repeat (3000) @(posedge clk);
    $display("longest wait in grants to others: %0d %0d %0d", max_wait[0], max_wait[1],
             max_wait[2]);
    drain();
  endtask

  task automatic t_throughput();
    int start_out;
    res_pct = 100;
    for (int src = 0; src < NSRC; src++) begin
      set_sources(0, 1'b0);
      src_pct[src] = 100;
      src_gen[src] = 1'b1;
      repeat (5) @(posedge clk);
      start_out = n_out;
      repeat (500) @(posedge clk);
      $display("source %0d alone: %0d words in 500 cycles", src, n_out - start_out);
      if (n_out - start_out < 500)
        error($sformatf("source %0d alone: not one word per cycle_now", src));
      drain();
    end
    set_sources(100, 1'b1);
    src_pct[0] = 0;
    repeat (5) @(posedge clk);
    start_out = n_out;
    repeat (500) @(posedge clk);
    $display("sources 1 and 2: %0d words in 500 cycles", n_out - start_out);
    if (n_out - start_out < 500) error($sformatf("two sources: not one word per cycle_now"));
    drain();
  endtask

  task automatic t_buffer();
    int in0;
    int start_out;
    drain();
    res_pct = 0;
    @(posedge clk);
    in0 = n_in[0] + n_in[1] + n_in[2];
    set_sources(100, 1'b1);
    repeat (30) @(posedge clk);
    if (n_in[0] + n_in[1] + n_in[2] - in0 != DEPTH)
      error($sformatf(
            "%0d words taken with res_ready low, buffer holds %0d",
            n_in[0] + n_in[1] + n_in[2] - in0,
            DEPTH
            ));
    $display("res_ready low: %0d words taken, then the inputs wait", DEPTH);
    res_pct = 100;
    @(posedge clk);  // res_ready follows res_pct at the next edge
    start_out = n_out;
    repeat (100) @(posedge clk);
    $display("res_ready high again: %0d words in 100 cycles", n_out - start_out);
    if (n_out - start_out < 100) error($sformatf("not one word per cycle_now after a stall"));
    // Alternating res_ready: the buffer keeps one word per taken cycle_now.
    for (int i = 0; i < 400; i++) begin
      res_pct = (i % 2) ? 100 : 0;
      @(posedge clk);
    end
    for (int i = 0; i < 400; i++) begin
      res_pct = (i % 5 == 0) ? 0 : 100;
      @(posedge clk);
    end
    drain();
  endtask

  task automatic t_random(int words);
    int target;
    for (int i = 0; i < NSRC; i++) begin
      src_pct[i] = rnd(5, 100);
      src_gen[i] = 1'b1;
    end
    res_pct = rnd(10, 100);
    $display("random: source valid %0d%% %0d%% %0d%%, res_ready %0d%%", src_pct[0], src_pct[1],
             src_pct[2], res_pct);
    target = n_out + words;
    while (n_out < target) begin
      @(posedge clk);
      if (rnd(0, 999) == 0) begin
        for (int i = 0; i < NSRC; i++) src_pct[i] = rnd(0, 100);
        res_pct = rnd(5, 100);
      end
    end
    drain();
  endtask

  task automatic t_reset_mid();
    for (int round = 0; round < 30; round++) begin
      for (int i = 0; i < NSRC; i++) begin
        src_pct[i] = rnd(20, 100);
        src_gen[i] = 1'b1;
      end
      res_pct = rnd(0, 100);
      repeat (rnd(1, 200)) @(posedge clk);
      apply_reset(rnd(1, 3));
    end
    drain();
    if (n_lost == 0) error($sformatf("bench: no reset hit a buffered word"));
  endtask

  // After reset the last grant points at lin_chk: with all three sources requesting from the
  // first cycle the order on res is cmd_rx, walker, lin_chk, cmd_rx, ... (spec, "res_tx"). The
  // sources raise valid at the falling edge that ends reset, so they request in the first
  // cycle res_tx is out of reset; reset comes in operation, with words buffered.
  task automatic t_rr_after_reset();
    for (int round = 0; round < 12; round++) begin
      int n_check;
      set_sources(100, 1'b1);
      res_pct = (round < 6) ? 100 : rnd(30, 100);
      repeat (rnd(3, 40)) @(posedge clk);
      $display("[%0d] reset in operation, %0d words buffered", cycle_now, exp_q.size());
      cr.reset(rnd(1, 3));
      for (int i = 0; i < NSRC; i++) begin
        s_valid[i] = 1'b1;
        s_data[i]  = src_q[i][0];
      end
      grant_log.delete();
      res_src_log.delete();
      repeat (40) @(posedge clk);
      n_check = (grant_log.size() < 30) ? grant_log.size() : 30;
      void'(check(n_check >= 12, "too few grants after reset"));
      for (int g = 0; g < n_check; g++)
      void'(check(
          grant_log[g] == g % NSRC,
          $sformatf(
              "grant %0d after reset to source %0d, expected %0d", g, grant_log[g], g % NSRC)
      ));
      for (int w = 0; w < res_src_log.size() && w < 30; w++)
      void'(check(
          res_src_log[w] == w % NSRC,
          $sformatf(
              "word %0d on res after reset from source %0d, expected %0d",
              w,
              res_src_log[w],
              w % NSRC)
      ));
      $display("grants after reset: %p", grant_log[0:n_check-1]);
    end
    // Between sources: two requesting, the third joining late, one dropping out.
    for (int round = 0; round < 4; round++) begin
      set_sources(0, 1'b1);
      src_pct[round%NSRC] = 100;
      src_pct[(round+1)%NSRC] = 100;
      res_pct = 100;
      cr.reset(2);
      grant_log.delete();
      repeat (20) @(posedge clk);
      src_pct[(round+2)%NSRC] = 100;
      repeat (20) @(posedge clk);
      src_pct[round%NSRC] = 0;
      repeat (20) @(posedge clk);
      $display("two sources from reset, third from cycle 20, first out at 40: %p",
               grant_log[0:(grant_log.size()<24?grant_log.size() : 24)-1]);
    end
    drain();
  endtask

  // ---------------------------------------------------------------- main
  initial begin
    int count;
    string test_name;
    rst_prev = 1'b1;
    seen_reset = 1'b0;
    probe_on = 1'b1;
    n_probes = 0;
    res_pct = 100;
    res_ready = 1'b0;
    n_out = 0;
    n_lost = 0;
    busy_cycles = 0;
    out_cycles = 0;
    for (int i = 0; i < NSRC; i++) begin
      s_valid[i] = 1'b0;
      s_data[i] = '0;
      src_pct[i] = 0;
      src_gen[i] = 1'b0;
      src_seq[i] = 0;
      n_sent[i] = 0;
      n_in[i] = 0;
      max_wait[i] = 0;
      wait_grants[i] = 0;
      last_seq_out[i] = 0;
      reset_since_out[i] = 1'b0;
    end
    last_grant = LAST_AFTER_RESET;
    if (!$value$plusargs("test=%s", test_name)) fatal_error("no +test=<name>");
    test_start(test_name);
    if (!$value$plusargs("count=%d", count)) count = 20000;
    cr.wait_cycles(4);
    cr.rst_n = 1'b1;
    @(posedge clk);
    case (test_name)
      "reset_state": t_reset_state();
      "fairness": t_fairness();
      "throughput": t_throughput();
      "buffer": t_buffer();
      "random": t_random(count);
      "reset_mid": t_reset_mid();
      "rr_after_reset": t_rr_after_reset();
      default: fatal_error($sformatf("unknown test %s", test_name));
    endcase
    repeat (4) @(posedge clk);
    // No loss, no duplication: every word a source handed over came out, or was in the buffer
    // at a reset.
    void'(check(
        n_sent[0] + n_sent[1] + n_sent[2] == n_out + n_lost + exp_q.size(),
        $sformatf(
            "%0d words sent, %0d out, %0d lost at reset, %0d buffered",
            n_sent[0] + n_sent[1] + n_sent[2],
            n_out,
            n_lost,
            exp_q.size())
    ));
    $display("%0d words out (per source in %0d %0d %0d), %0d lost at reset, %0d same-cycle probes",
             n_out, n_in[0], n_in[1], n_in[2], n_lost, n_probes);
    test_finish(10);
  end
endmodule

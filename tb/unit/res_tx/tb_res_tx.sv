// tb_res_tx: unit bench of res_tx. Three bench sources and a result sink with random or directed
// valid/ready; a model of the round-robin arbiter and the two-entry buffer (doc/spec.rst,
// "res_tx") predicts every grant and every result word.
module tb_res_tx;
  localparam int NSRC = 3;
  localparam int DEPTH = 2;

  string  test_name;

  // ---------------------------------------------------------------- clock, reset, DUT
  logic   clk;
  logic   rst_n;
  longint cycle;
  initial clk = 1'b0;
  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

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
  int src_pct[NSRC];  // probability a source with words raises valid in a cycle
  bit src_gen[NSRC];  // the source always has words to send
  int res_pct;  // probability res_ready is high
  logic [31:0] src_q[NSRC][$];
  int src_seq[NSRC];
  longint n_sent[NSRC];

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

  // A source's ready must not follow res_ready within the cycle, and res_valid/res_data come
  // from registers: flip res_ready between the edges and look again.
  bit probe_on;
  longint n_probes;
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
        $fatal(1, "[%0d] a source's ready changed with res_ready in the same cycle", cycle);
      if (res_valid !== v0 || res_data !== d0)
        $fatal(1, "[%0d] res_valid/res_data changed with res_ready in the same cycle", cycle);
      res_ready = keep;
      n_probes++;
    end
  end

  // ---------------------------------------------------------------- reference model
  logic [31:0] exp_q[$];  // words in the buffer, oldest first
  int last_grant;  // -1: unknown (after reset)
  logic rst_prev;
  bit seen_reset;
  longint n_in[NSRC];
  longint n_out;
  longint n_lost;
  int grant_log[$];
  int wait_grants[NSRC];  // grants to others while this source waited
  int max_wait[NSRC];
  longint busy_cycles;  // cycles with a word in the buffer
  longint out_cycles;  // cycles with a transfer on res

  always @(posedge clk) begin : monitor
    int expected;
    int taken;
    int n_taken;
    if (!rst_n) begin
      if (seen_reset && !rst_prev && res_valid) $fatal(1, "[%0d] res_valid high in reset", cycle);
      seen_reset = 1'b1;
      n_lost += exp_q.size();
      exp_q.delete();
      last_grant = -1;
      for (int i = 0; i < NSRC; i++) wait_grants[i] = 0;
    end else if (seen_reset) begin
      if ($isunknown(
              res_valid
          ) || $isunknown(
              s_ready[0]
          ) || $isunknown(
              s_ready[1]
          ) || $isunknown(
              s_ready[2]
          ))
        $fatal(1, "[%0d] X on res_valid or a ready", cycle);
      // Output side: registered, valid whenever the buffer holds a word, oldest word first.
      if (res_valid !== (exp_q.size() > 0))
        $fatal(1, "[%0d] res_valid %0d with %0d words buffered", cycle, res_valid, exp_q.size());
      if (res_valid && res_data !== exp_q[0])
        $fatal(1, "[%0d] res_data %h, expected %h", cycle, res_data, exp_q[0]);
      if (exp_q.size() > 0) busy_cycles++;
      // Input side: with room, exactly one word from the next requesting source after the last
      // grant; without room, none.
      expected = -1;
      for (int step = 1; step <= NSRC; step++) begin
        int src;
        src = (last_grant < 0) ? step - 1 : (last_grant + step) % NSRC;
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
      if (n_taken > 1) $fatal(1, "[%0d] %0d words taken in one cycle", cycle, n_taken);
      if (exp_q.size() >= DEPTH && n_taken != 0)
        $fatal(1, "[%0d] word taken from source %0d with the buffer full", cycle, taken);
      if (exp_q.size() < DEPTH && expected >= 0 && n_taken == 0)
        $fatal(1, "[%0d] buffer has room and source %0d requests, nothing taken", cycle, expected);
      if (n_taken == 1 && last_grant >= 0 && taken != expected)
        $fatal(
            1,
            "[%0d] grant to source %0d, round-robin after %0d gives %0d",
            cycle,
            taken,
            last_grant,
            expected
        );
      if (res_valid && res_ready) begin
        void'(exp_q.pop_front());
        n_out++;
        out_cycles++;
      end
      if (n_taken == 1) begin
        exp_q.push_back(s_data[taken]);
        n_in[taken]++;
        for (int i = 0; i < NSRC; i++) begin
          if (i != taken && s_valid[i]) begin
            wait_grants[i]++;
            if (wait_grants[i] > max_wait[i]) max_wait[i] = wait_grants[i];
            if (wait_grants[i] > NSRC - 1)
              $fatal(1, "[%0d] source %0d passed over %0d times", cycle, i, wait_grants[i]);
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
    rst_n <= 1'b0;
    $display("[%0d] reset for %0d cycles", cycle + 1, cycles);
    $fflush();
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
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
    if (res_valid) $fatal(1, "res_valid with no source");
    src_q[1].push_back(32'h1234_5678);
    src_pct[1] = 100;
    repeat (5) @(posedge clk);
    if (n_out != 1) $fatal(1, "one word in, %0d out", n_out);
  endtask

  task automatic t_fairness();
    longint start_out;
    set_sources(100, 1'b1);
    res_pct = 100;
    repeat (10) @(posedge clk);
    clear_log();
    start_out = n_out;
    repeat (600) @(posedge clk);
    $display("grants with all three requesting: %p", grant_log);
    for (int i = 1; i < grant_log.size(); i++)
      if (grant_log[i] != (grant_log[i-1] + 1) % NSRC) $fatal(1, "grants do not rotate 0,1,2");
    $display("words out in 600 cycles: %0d (per source %0d %0d %0d)", n_out - start_out, n_in[0],
             n_in[1], n_in[2]);
    if (n_out - start_out < 599) $fatal(1, "not one word per cycle with all sources requesting");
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
    longint start_out;
    res_pct = 100;
    for (int src = 0; src < NSRC; src++) begin
      set_sources(0, 1'b0);
      src_pct[src] = 100;
      src_gen[src] = 1'b1;
      repeat (5) @(posedge clk);
      start_out = n_out;
      repeat (500) @(posedge clk);
      $display("source %0d alone: %0d words in 500 cycles", src, n_out - start_out);
      if (n_out - start_out < 500) $fatal(1, "source %0d alone: not one word per cycle", src);
      drain();
    end
    set_sources(100, 1'b1);
    src_pct[0] = 0;
    repeat (5) @(posedge clk);
    start_out = n_out;
    repeat (500) @(posedge clk);
    $display("sources 1 and 2: %0d words in 500 cycles", n_out - start_out);
    if (n_out - start_out < 500) $fatal(1, "two sources: not one word per cycle");
    drain();
  endtask

  task automatic t_buffer();
    longint in0;
    longint start_out;
    drain();
    res_pct = 0;
    @(posedge clk);
    in0 = n_in[0] + n_in[1] + n_in[2];
    set_sources(100, 1'b1);
    repeat (30) @(posedge clk);
    if (n_in[0] + n_in[1] + n_in[2] - in0 != DEPTH)
      $fatal(
          1,
          "%0d words taken with res_ready low, buffer holds %0d",
          n_in[0] + n_in[1] + n_in[2] - in0,
          DEPTH
      );
    $display("res_ready low: %0d words taken, then the inputs wait", DEPTH);
    res_pct = 100;
    @(posedge clk);  // res_ready follows res_pct at the next edge
    start_out = n_out;
    repeat (100) @(posedge clk);
    $display("res_ready high again: %0d words in 100 cycles", n_out - start_out);
    if (n_out - start_out < 100) $fatal(1, "not one word per cycle after a stall");
    // Alternating res_ready: the buffer keeps one word per taken cycle.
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
    longint target;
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
    if (n_lost == 0) $fatal(1, "bench: no reset hit a buffered word");
  endtask

  // ---------------------------------------------------------------- main
  longint max_cycles;
  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 1_000_000;
    repeat (max_cycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", max_cycles);
  end

  initial begin
    int count;
    cycle = 0;
    rst_n = 1'b0;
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
    end
    last_grant = -1;
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=<name>");
    if (!$value$plusargs("count=%d", count)) count = 20000;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    case (test_name)
      "reset_state": t_reset_state();
      "fairness": t_fairness();
      "throughput": t_throughput();
      "buffer": t_buffer();
      "random": t_random(count);
      "reset_mid": t_reset_mid();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    repeat (4) @(posedge clk);
    // No loss, no duplication: every word a source handed over came out, or was in the buffer
    // at a reset.
    if (n_sent[0] + n_sent[1] + n_sent[2] != n_out + n_lost + exp_q.size())
      $fatal(
          1,
          "%0d words sent, %0d out, %0d lost at reset, %0d buffered",
          n_sent[0] + n_sent[1] + n_sent[2],
          n_out,
          n_lost,
          exp_q.size()
      );
    $display("%0d words out (per source in %0d %0d %0d), %0d lost at reset, %0d same-cycle probes",
             n_out, n_in[0], n_in[1], n_in[2], n_lost, n_probes);
    $display("TEST PASSED %s", test_name);
    $finish;
  end
endmodule

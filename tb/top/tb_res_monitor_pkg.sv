// tb_res_monitor_pkg: result-stream monitor. Drives res_ready (random stalls), checks the
// valid/ready rules of res, hands every word taken to the scoreboard and times RUN latency:
// 2L+3 for an experiment that ends at a node it entered (and a quiet RUN's SUMMARY after one OK
// experiment), 2L+4 after a CHECK cycle, never above the 2L+4 target.
package tb_res_monitor_pkg;
  import twig_seq_pkg::*;
  import tb_common_pkg::*;
  import tb_scoreboard_pkg::*;
  import tb_target_pkg::*;

  typedef struct {
    longint unsigned run_cycle;  // cycle the RUN word was taken on cmd
    int unsigned index;  // which walker verdict (counted since reset) is its first
    int unsigned x_base;  // symbols taken before the RUN word
    bit quiet;
  } latency_probe_t;

  class tb_res_monitor;
    tb_scoreboard sb;
    tb_target target;

    int resstall_percent;
    bit res_ready_next;

    pins_t prev;
    bit have_prev;
    bit swap_in_progress;  // SWAP taken, cmd_ready not yet back
    bit commit_in_progress;  // SET_LIN taken, cmd_ready not yet back (commit wait)
    longint unsigned word_first_cycle;  // first cycle the word now on res was valid

    // Walker verdicts counted since reset: taken by res_tx (probe) and taken on res.
    int unsigned walk_into_res_tx;
    int unsigned walk_on_res;

    // RUN latency: from the RUN word taken to its first verdict valid on res, <= 2L+4.
    bit latency_on;
    bit run_candidate;
    bit run_candidate_ideal;
    longint unsigned run_candidate_cycle;
    int unsigned run_candidate_index;
    bit run_candidate_quiet;
    int unsigned run_candidate_x;
    int unsigned x_taken;
    latency_probe_t probes[$];
    int unsigned measured;
    int unsigned skipped;
    int worst_latency[int];  // per L
    int worst_by_kind[string][int];  // per ending and L
    int worst_margin;
    int worst_margin_steps;

    function new(tb_scoreboard sb, tb_target target);
      this.sb = sb;
      this.target = target;
      resstall_percent = 0;
      res_ready_next = 1;
      have_prev = 0;
      latency_on = 0;
      measured = 0;
      skipped = 0;
      worst_margin = 1 << 30;
      worst_margin_steps = -1;
      reset_state();
    endfunction

    function void reset_state();
      swap_in_progress = 0;
      commit_in_progress = 0;
      x_taken = 0;
      walk_into_res_tx = 0;
      walk_on_res = 0;
      run_candidate = 0;
      probes.delete();
    endfunction

    function bit peers_ideal();
      return target.always_ready() && resstall_percent == 0;
    endfunction

    function void time_verdict(logic [31:0] word, longint unsigned cycle);
      int steps;
      int latency;
      int limit;
      int exact;
      string kind;
      latency_probe_t probe;
      if (probes.size() == 0 || probes[0].index != walk_on_res) return;
      probe = probes.pop_front();
      if (!peers_ideal()) begin
        skipped++;
        return;
      end
      latency = int'(word_first_cycle - probe.run_cycle);
      exact   = -1;
      if (word[29:27] == ST_SUMMARY) begin
        // Only a one-experiment quiet RUN ending OK offers its SUMMARY where a verdict would be.
        if (word[26:19] != 1 || word[18:11] != 0) begin
          skipped++;
          return;
        end
        steps = int'(x_taken - probe.x_base);
        kind  = "SUMMARY";
        exact = 2 * steps + 3;
      end else begin
        steps = int'(word[5:0]);
        // In a quiet RUN the first word shown belongs to the first experiment only if every
        // symbol taken since the RUN is counted in it.
        if (probe.quiet && int'(x_taken - probe.x_base) != steps) begin
          skipped++;
          return;
        end
        kind = status_name(word[29:27]);
        if (word[29:27] == ST_OK || word[29:27] == ST_ILLEGAL_Y) exact = 2 * steps + 3;
        if (word[29:27] == ST_BUDGET) exact = 2 * steps + 4;
      end
      limit = 2 * steps + 4;
      measured++;
      if (!worst_latency.exists(steps) || latency > worst_latency[steps])
        worst_latency[steps] = latency;
      if (!worst_by_kind.exists(
              kind
          ) || !worst_by_kind[kind].exists(
              steps
          ) || latency > worst_by_kind[kind][steps])
        worst_by_kind[kind][steps] = latency;
      if (limit - latency < worst_margin) begin
        worst_margin = limit - latency;
        worst_margin_steps = steps;
      end
      if (latency > limit)
        $fatal(
            1,
            "[cycle %0d] latency: %08h valid on res %0d cycles after its RUN, 2L+4 = %0d",
            cycle,
            word,
            latency,
            limit
        );
      if (exact >= 0 && latency != exact)
        $fatal(
            1,
            "[cycle %0d] latency: %08h (%s, L=%0d) valid on res %0d cycles after its RUN, the specification's timing gives %0d",
            cycle,
            word,
            kind,
            steps,
            latency,
            exact
        );
    endfunction

    function void tick(pins_t pins, longint unsigned cycle);
      if (!pins.rst_n) begin
        reset_state();
        prev = pins;
        have_prev = 1;
        res_ready_next = 1;
        return;
      end
      if (have_prev && prev.rst_n) begin
        // Valid/ready: a word not taken stays valid with the same data.
        if (prev.res_valid && !prev.res_ready) begin
          if (!pins.res_valid)
            $fatal(
                1, "[cycle %0d] res_valid fell without a transfer (word %08h)", cycle, prev.res_data
            );
          if (pins.res_data !== prev.res_data)
            $fatal(
                1,
                "[cycle %0d] res_data changed from %08h to %08h while not taken",
                cycle,
                prev.res_data,
                pins.res_data
            );
        end
      end
      if (pins.res_valid && (!have_prev || !prev.rst_n || !prev.res_valid || prev.res_ready))
        word_first_cycle = cycle;

      // cmd_ready is low only while a command is in progress: a word of cmd_rx not yet on
      // res (its expectation still pending) or a SWAP waiting for its flip. Anything else
      // would break the one-word-per-cycle stream of the other commands.
      if (have_prev && prev.rst_n) begin
        if (swap_in_progress && pins.cmd_ready) swap_in_progress = 0;
        if (commit_in_progress && pins.cmd_ready) commit_in_progress = 0;
        if (!pins.cmd_ready && !swap_in_progress && !commit_in_progress && sb.pending(SRC_CMD) == 0)
          $fatal(1, "[cycle %0d] cmd_ready low with no command in progress", cycle);
      end
      if (pins.cmd_valid && pins.cmd_ready && pins.cmd_data[31:28] == OPC_SWAP)
        swap_in_progress = 1;
      if (pins.cmd_valid && pins.cmd_ready && pins.cmd_data[31:28] == OPC_SET_LIN)
        commit_in_progress = 1;

      // A RUN taken while no RUN is in progress starts one if busy rises two cycles later.
      if (run_candidate && cycle == run_candidate_cycle + 2) begin
        if (pins.busy && latency_on) begin
          if (run_candidate_ideal) begin
            latency_probe_t probe;
            probe.run_cycle = run_candidate_cycle;
            probe.index = run_candidate_index;
            probe.x_base = run_candidate_x;
            probe.quiet = run_candidate_quiet;
            probes.push_back(probe);
          end else skipped++;
        end
        run_candidate = 0;
      end
      if (pins.walk_valid && pins.walk_ready) walk_into_res_tx++;
      if (pins.cmd_valid && pins.cmd_ready && pins.cmd_data[31:28] == OPC_RUN && !pins.busy &&
          !run_candidate) begin
        run_candidate = 1;
        run_candidate_cycle = cycle;
        run_candidate_index = walk_into_res_tx + 1;
        run_candidate_ideal = peers_ideal();
        run_candidate_quiet = pins.cmd_data[F_QUIET_BIT];
        run_candidate_x = x_taken;
      end
      if (pins.x_valid && pins.x_ready) x_taken++;

      if (pins.res_valid && pins.res_ready) begin
        sb.check(pins.res_data, cycle);
        if (word_source(pins.res_data) == SRC_WALK) begin
          walk_on_res++;
          time_verdict(pins.res_data, cycle);
        end
      end
      res_ready_next = (resstall_percent == 0) || ($urandom_range(99, 0) >= resstall_percent);
      prev = pins;
      have_prev = 1;
    endfunction

    function void report();
      if (!latency_on) begin
        $display("latency: not measured in this case");
        return;
      end
      foreach (worst_latency[steps])
      $display(
          "latency: L=%0d worst %0d cycles, target 2L+4 = %0d, margin %0d",
          steps,
          worst_latency[steps],
          2 * steps + 4,
          2 * steps + 4 - worst_latency[steps]
      );
      foreach (worst_by_kind[kind, steps])
      $display("latency: %s L=%0d worst %0d cycles", kind, steps, worst_by_kind[kind][steps]);
      $display(
          "latency: worst 2L+4 margin %0d cycles (at L=%0d), %0d experiments measured, %0d skipped (peers not always ready)",
          worst_margin, worst_margin_steps, measured, skipped);
      if (measured == 0) $fatal(1, "latency: latency_check set but no experiment was measured");
    endfunction
  endclass

endpackage

// tb_port_checker_pkg: per-cycle checks of what the pins show: reset values, y_ready, busy and
// fail against the RUNs and CLEAR_FAILs taken, and every walker step (x valid/ready with its
// withdrawals at TIMEOUT and at a parity error, the response window, the next x, the CHECK
// cycle or the verdict after a response, quiet RUNs with their SUMMARY).
package tb_port_checker_pkg;
  import twig_seq_pkg::*;
  import tb_common_pkg::*;
  import tb_irq_check_pkg::*;

  typedef enum {
    P_IDLE,       // no step in flight, no verdict held
    P_WAIT_X,     // x valid, not yet taken
    P_WAIT_Y,     // x taken, waiting for the response
    P_RESPONDED,  // response accepted in the previous cycle
    P_AFTER,      // two cycles after the response, nothing shown in between: CHECK or hidden OK
    P_VERDICT     // verdict or SUMMARY valid towards res_tx, not yet taken
  } phase_e;

  class tb_port_checker;
    pins_t prev;
    bit have_prev;
    bit reset_seen;

    // RUN and busy.
    bit run_pending;
    longint unsigned run_pending_cycle;
    int run_pending_count;
    bit run_pending_quiet;
    bit run_pending_periodic;
    bit run_pending_stop;
    // Periodic check (busy high throughout). Each period's RUN begins at period_tmr's start
    // strobe; the bench finds it by its first sign on the pins (first x, a verdict made without
    // x, or the SUMMARY of a RUN cancelled at its first boundary) and checks it against the start
    // cycles the case may give, counted from the arm strobe's cycle.
    bit per_mode;
    int per_count;
    bit per_stop;
    longint unsigned per_arm;
    longint unsigned expected_starts[$];
    longint unsigned per_starts[$];
    int unsigned per_runs;
    // The check's active flag as period_tmr has it, and the first ABORT strobe of the check: busy
    // falls by the registered rule once the check's last word is taken (walker, "Periodic RUNs").
    bit per_active;
    bit per_abort_seen;
    longint unsigned per_abort_strobe;
    bit per_fall_set;
    longint unsigned per_fall_due;
    // A swap may be pending (a SWAP taken, cmd_ready not back yet) in each of the last cycles:
    // while the steps of cycle c are checked, bit i is cycle c-1-i.
    logic [3:0] swap_pending_hist;
    // RUN ends after which no check is active (the cycle of run_end), for the irq check's
    // RUN_DONE.
    longint unsigned run_done_cycles[$];
    // walkat: the cycles in which the next walker words (verdict or SUMMARY) are first valid.
    longint unsigned walk_at[$];
    // A walker register was upset (wupset): its copy check may end the experiment in any cycle.
    bit register_upset;
    // Every experiment's end, for the irq check's TRACE source.
    exp_end_t ends[$];
    bit abort_pending;
    bit in_run;
    bit run_quiet;
    int remaining;
    bit abort_seen;
    bit cancel_allowed;  // BANK_ERROR or a re-check VALIDATE may cancel the repeats
    bit summary_taken;
    longint unsigned last_take_cycle;

    // CLEAR_FAIL taken in cycle e: fail is low in e+2 unless a non-OK verdict appears then. Words
    // may come back to back, so every taken CLEAR_FAIL is kept until its cycle has passed.
    longint unsigned clear_cycles[$];

    // SWAP taken and cmd_ready not yet back: a swap may be pending at the boundary.
    bit swap_outstanding;
    longint unsigned swap_cycle;

    // Walker step.
    phase_e phase;
    longint unsigned step_start;
    longint unsigned response_cycle;
    bit taken_first_cycle;  // x of the current node taken in its first cycle
    int steps_in_experiment;

    // Verdict taken (or hidden OK) to the next experiment's first x or verdict.
    bit gap_open;
    longint unsigned gap_from;
    bit gap_swap;
    int worst_gap;
    int worst_gap_swap;
    int unsigned gaps;
    int unsigned starts;
    int unsigned experiments;
    int unsigned hidden_ok;
    int unsigned summaries;
    int unsigned bank_errors;
    int unsigned timeouts_x;
    int unsigned timeouts_y;
    int unsigned fail_rises;
    int unsigned fail_clears;
    int unsigned y_ready_low_cycles;

    function new();
      have_prev = 0;
      reset_seen = 0;
      worst_gap = -1;
      worst_gap_swap = -1;
      per_runs = 0;
      gaps = 0;
      starts = 0;
      experiments = 0;
      hidden_ok = 0;
      summaries = 0;
      bank_errors = 0;
      timeouts_x = 0;
      timeouts_y = 0;
      fail_rises = 0;
      fail_clears = 0;
      y_ready_low_cycles = 0;
      reset_state();
    endfunction

    function void reset_state();
      run_pending = 0;
      abort_pending = 0;
      in_run = 0;
      run_quiet = 0;
      remaining = 0;
      abort_seen = 0;
      cancel_allowed = 0;
      summary_taken = 0;
      clear_cycles.delete();
      swap_outstanding = 0;
      per_mode = 0;
      per_active = 0;
      per_abort_seen = 0;
      per_fall_set = 0;
      swap_pending_hist = '0;
      run_done_cycles.delete();
      register_upset = 0;
      phase = P_IDLE;
      steps_in_experiment = 0;
      taken_first_cycle = 0;
      gap_open = 0;
    endfunction

    // A verdict or SUMMARY leaves the walker: a walker status, the symbols taken counted, a
    // TIMEOUT only where the pins show one, a BANK_ERROR only where `bank_error_ok` allows it.
    function void note_end(longint unsigned cycle, logic [2:0] status);
      exp_end_t ended;
      ended.cycle  = cycle;
      ended.status = status;
      ends.push_back(ended);
    endfunction

    // A period's RUN shows its first sign in `cycle`, `lead` cycles after a start strobe whose
    // cycle began the first experiment (its x: 1; a verdict after a CHECK cycle at the root, or
    // the SUMMARY of a RUN cancelled at its first boundary: 2). With a swap pending in the start
    // cycle (`swap_may_delay`) the first experiment starts one cycle later (walker, "RUN
    // bookkeeping"), so the strobe may be one cycle earlier.
    function void periodic_start(longint unsigned cycle, int lead, bit swap_may_delay);
      longint unsigned strobe;
      strobe = cycle - longint'(lead);
      remaining = per_count;
      per_runs++;
      if (expected_starts.size() > 0) begin
        longint unsigned wanted;
        wanted = expected_starts.pop_front();
        if (per_arm + wanted != strobe && !(swap_may_delay && per_arm + wanted + 1 == strobe))
          $fatal(
              1,
              "[cycle %0d] periodic RUN %0d: its first sign fits a start strobe %0d cycles after the arm%s, expected %0d",
              cycle,
              per_runs,
              strobe - per_arm,
              swap_may_delay ? " (or one earlier, a swap pending)" : "",
              wanted
          );
        strobe = per_arm + wanted;
      end
      per_starts.push_back(strobe);
    endfunction

    // The check's end word: a SUMMARY is taken in `cycle` and the check is over after it when
    // period_tmr's active flag was already low, or it raises `ends` (the RUN cut short, or failed
    // with stop on fail): busy falls in the next cycle. An ABORT strobe in this cycle ends the
    // check with active still high in it: busy falls a cycle later. Otherwise the check goes on.
    function void periodic_summary_taken(logic [31:0] word, longint unsigned cycle);
      bit active_now;
      bit ends;
      active_now = per_active && !(per_abort_seen && per_abort_strobe < cycle);
      ends = int'(word[26:19]) < per_count || (word[18:11] != '0 && per_stop);
      if (active_now && !ends && !(per_abort_seen && per_abort_strobe == cycle)) return;
      per_fall_due = cycle + ((active_now && !ends) ? 2 : 1);
      per_fall_set = 1;
      per_active   = 0;
      run_done_cycles.push_back(cycle);
    endfunction

    function void verdict_valid(logic [31:0] word, bit is_timeout, bit bank_error_ok,
                                longint unsigned cycle);
      logic [2:0] status;
      status = word[29:27];
      if (word[31:30] != RTYPE_VERDICT || status == ST_LIN_MISMATCH)
        $fatal(1, "[cycle %0d] walker word %08h is not a walker verdict", cycle, word);
      if (status == ST_SUMMARY) begin
        if (!run_quiet) $fatal(1, "[cycle %0d] SUMMARY %08h outside a quiet RUN", cycle, word);
        if (steps_in_experiment > 0) begin
          // Offered where the last experiment's OK verdict would have been.
          hidden_ok++;
          experiments++;
          steps_in_experiment = 0;
          remaining--;
          note_end(cycle, ST_OK);
        end
        summaries++;
        phase = P_VERDICT;
        return;
      end
      if (run_quiet && status == ST_OK)
        $fatal(1, "[cycle %0d] quiet RUN sends an OK verdict %08h", cycle, word);
      if (is_timeout != (status == ST_TIMEOUT))
        $fatal(
            1,
            "[cycle %0d] walker verdict %08h, the pins show %s",
            cycle,
            word,
            is_timeout ? "a TIMEOUT" : "no TIMEOUT"
        );
      if (status == ST_BANK_ERROR) begin
        if (!bank_error_ok)
          $fatal(
              1,
              "[cycle %0d] BANK_ERROR %08h not in the cycle after an entered node's first cycle or a CHECK",
              cycle,
              word
          );
        bank_errors++;
      end
      if (int'(word[5:0]) != steps_in_experiment)
        $fatal(
            1,
            "[cycle %0d] walker verdict %08h, but %0d symbols were taken",
            cycle,
            word,
            steps_in_experiment
        );
      steps_in_experiment = 0;
      experiments++;
      register_upset = 0;
      note_end(cycle, status);
      phase = P_VERDICT;
    endfunction

    function void x_presented(pins_t pins, longint unsigned cycle, bit first_cycle);
      if (first_cycle) begin
        step_start = cycle;
        taken_first_cycle = pins.x_ready;
      end
      if (pins.x_ready) begin
        steps_in_experiment++;
        phase = P_WAIT_Y;
      end else phase = P_WAIT_X;
    endfunction

    // A verdict reached without entering a node (CHECK cycle): BUDGET, NO_MATCH or BANK_ERROR.
    function void check_verdict(pins_t pins, longint unsigned cycle);
      logic [2:0] status;
      status = pins.walk_data[29:27];
      if (pins.walk_data[31:30] == RTYPE_VERDICT && status != ST_BUDGET && status != ST_NO_MATCH &&
          status != ST_BANK_ERROR && status != ST_SUMMARY)
        $fatal(
            1,
            "[cycle %0d] walker verdict %08h after a CHECK cycle (only BUDGET, NO_MATCH, BANK_ERROR)",
            cycle,
            pins.walk_data
        );
      verdict_valid(pins.walk_data, 0, 1, cycle);
    endfunction

    // A SUMMARY with completed 0 between a check's RUNs, first valid in `cycle`: a period start
    // in cycle-2 whose RUN was cancelled at its first boundary, or the all-zero SUMMARY of an
    // ABORT with no RUN in progress. An ABORT strobe by cycle-2 leaves no start there (the check is
    // over, or the strobe keeps the start from being driven); one in cycle-1 leaves both open, and
    // the start cycles the case gives decide.
    function bit cancelled_start(longint unsigned cycle);
      if (!per_abort_seen || per_abort_strobe >= cycle) return 1;
      if (per_abort_strobe + 1 < cycle) return 0;
      return expected_starts.size() > 0 && per_arm + expected_starts[0] + 2 == cycle;
    endfunction

    function void step_checks(pins_t pins, longint unsigned cycle);
      longint unsigned t;
      t = cycle - step_start + 1;
      if (phase == P_VERDICT && prev.walk_valid && prev.walk_ready) phase = P_IDLE;
      case (phase)
        P_IDLE: begin
          if (pins.walk_valid && pins.x_valid)
            $fatal(1, "[cycle %0d] x valid and a walker word at once", cycle);
          if (pins.walk_valid) begin
            // No symbol applied: a SUMMARY, or the root decided on and checked (CHECK cycle).
            if (pins.walk_data[29:27] != ST_SUMMARY && pins.walk_data[26:0] != '0)
              $fatal(
                  1, "[cycle %0d] walker verdict %08h with no symbol applied", cycle, pins.walk_data
              );
            if (per_mode && in_run && remaining <= 0) begin
              if (pins.walk_data[29:27] != ST_SUMMARY)
                periodic_start(cycle, 2, swap_pending_hist[2]);
              else if (pins.walk_data[26:19] == '0 && cancelled_start(cycle))
                periodic_start(cycle, 2, 0);
            end
            check_verdict(pins, cycle);
          end else if (pins.x_valid) begin
            if (per_mode && in_run && remaining <= 0)
              periodic_start(cycle, 1, swap_pending_hist[1]);
            x_presented(pins, cycle, 1);
          end
        end
        P_WAIT_X: begin
          if (!pins.x_valid) begin
            if (t == 2 && pins.walk_valid && pins.walk_data[29:27] == ST_BANK_ERROR) begin
              // Parity error in the node whose x was presented in its first cycle: withdrawn.
              verdict_valid(pins.walk_data, 0, 1, cycle);
            end else begin
              if (t != cfg.timeout_cyc + 1)
                $fatal(
                    1,
                    "[cycle %0d] x_valid withdrawn after %0d cycles, only allowed after TIMEOUT_CYC=%0d or at a parity error",
                    cycle,
                    t - 1,
                    cfg.timeout_cyc
                );
              if (!pins.walk_valid)
                $fatal(
                    1, "[cycle %0d] x timed out but no verdict follows in the next cycle", cycle
                );
              timeouts_x++;
              verdict_valid(pins.walk_data, 1, 0, cycle);
            end
          end else begin
            if (pins.walk_valid)
              $fatal(1, "[cycle %0d] walker verdict while x is still valid", cycle);
            if (pins.x_data !== prev.x_data)
              $fatal(
                  1,
                  "[cycle %0d] x_data changed from %0d to %0d while not taken",
                  cycle,
                  prev.x_data,
                  pins.x_data
              );
            if (t > cfg.timeout_cyc)
              $fatal(
                  1,
                  "[cycle %0d] x_valid held for %0d cycles without x_ready, beyond TIMEOUT_CYC",
                  cycle,
                  t
              );
            x_presented(pins, cycle, 0);
          end
        end
        P_WAIT_Y: begin
          if (pins.x_valid)
            $fatal(1, "[cycle %0d] x_valid while the response is still awaited", cycle);
          if (t == 2 && taken_first_cycle && pins.walk_valid &&
              pins.walk_data[29:27] == ST_BANK_ERROR) begin
            // Parity error in a node whose x was taken in its first cycle: x counts as applied.
            verdict_valid(pins.walk_data, 0, 1, cycle);
          end else if (register_upset && pins.walk_valid &&
                       pins.walk_data[29:27] == ST_BANK_ERROR) begin
            // A checked copy upset in the walker's registers: BANK_ERROR at the end of the
            // cycle it is seen in, the symbol taken counts.
            verdict_valid(pins.walk_data, 0, 1, cycle);
          end else if (t == cfg.timeout_cyc + 1) begin
            // Nothing accepted up to t = TIMEOUT_CYC: the TIMEOUT verdict is registered then.
            if (!pins.walk_valid)
              $fatal(1, "[cycle %0d] no response by t=TIMEOUT_CYC but no TIMEOUT verdict", cycle);
            timeouts_y++;
            verdict_valid(pins.walk_data, 1, 0, cycle);
          end else begin
            if (pins.walk_valid)
              $fatal(
                  1,
                  "[cycle %0d] walker verdict %08h while waiting for the response (t=%0d)",
                  cycle,
                  pins.walk_data,
                  t
              );
            if (pins.y_valid && pins.y_ready) begin
              phase = P_RESPONDED;
              response_cycle = cycle;
            end
          end
        end
        P_RESPONDED: begin
          if (pins.walk_valid && pins.x_valid)
            $fatal(1, "[cycle %0d] x valid and verdict at once", cycle);
          // The selected candidate failing its parity check ends in BANK_ERROR then too.
          if (pins.walk_valid) verdict_valid(pins.walk_data, 0, 1, cycle);
          else if (pins.x_valid) x_presented(pins, cycle, 1);
          else phase = P_AFTER;
        end
        P_AFTER: begin
          if (pins.x_valid)
            $fatal(
                1, "[cycle %0d] x valid two cycles after a response with nothing between", cycle
            );
          if (pins.walk_valid && pins.walk_data[29:27] == ST_SUMMARY) begin
            // Only a RUN cut short at this boundary (ABORT, a bank fault) may show its SUMMARY
            // a cycle after the last OK verdict would have been offered.
            if (!abort_seen && !cancel_allowed)
              $fatal(
                  1,
                  "[cycle %0d] quiet RUN's SUMMARY two cycles after the last response, not in the cycle its OK verdict would have been",
                  cycle
              );
            // The last experiment ended OK in the cycle after its response, not shown.
            if (steps_in_experiment > 0) begin
              hidden_ok++;
              experiments++;
              steps_in_experiment = 0;
              remaining--;
              note_end(cycle - 1, ST_OK);
            end
            verdict_valid(pins.walk_data, 0, 0, cycle);
          end else if (pins.walk_valid) check_verdict(pins, cycle);
          else if (run_quiet) begin
            // An OK verdict of a quiet RUN is not held: it would have been offered in the
            // cycle after the response; the next repeat follows as after a verdict taken then.
            hidden_ok++;
            experiments++;
            steps_in_experiment = 0;
            note_end(cycle - 1, ST_OK);
            remaining--;
            // The last one offers the SUMMARY in that cycle instead (a period's RUN whose
            // verdicts were all OK ends without a word, unless it is the check's last).
            if (remaining <= 0 && !abort_seen && !cancel_allowed && !per_mode)
              $fatal(
                  1,
                  "[cycle %0d] quiet RUN's last experiment ended OK but no SUMMARY in the cycle after its response",
                  cycle
              );
            phase = P_IDLE;
            gap_open = !(per_mode && remaining <= 0);
            gap_from = response_cycle + 1;
            gap_swap = swap_outstanding;
          end else
            $fatal(
                1,
                "[cycle %0d] neither the next x nor a verdict in the two cycles after the response",
                cycle
            );
        end
        default: begin  // P_VERDICT
          if (pins.x_valid) $fatal(1, "[cycle %0d] x_valid while a verdict is held", cycle);
          if (!pins.walk_valid)
            $fatal(1, "[cycle %0d] walker verdict withdrawn before res_tx took it", cycle);
          if (pins.walk_data !== prev.walk_data)
            $fatal(1, "[cycle %0d] walker verdict changed while held", cycle);
        end
      endcase
    endfunction

    function void reset_checks(pins_t pins, longint unsigned cycle);
      if (!pins.cmd_ready || pins.res_valid || pins.x_valid || pins.lin_rec_valid ||
          pins.lin_alarm || pins.busy || pins.fail)
        $fatal(
            1,
            "[cycle %0d] after reset: cmd_ready=%0d res_valid=%0d x_valid=%0d lin_rec_valid=%0d lin_alarm=%0d busy=%0d fail=%0d",
            cycle,
            pins.cmd_ready,
            pins.res_valid,
            pins.x_valid,
            pins.lin_rec_valid,
            pins.lin_alarm,
            pins.busy,
            pins.fail
        );
    endfunction

    // fail rises exactly with a new non-OK walker verdict and falls only two cycles after a
    // CLEAR_FAIL word is taken (its strobe acts at the end of the next cycle).
    function void fail_checks(pins_t pins, longint unsigned cycle);
      bit new_word;
      bit new_non_ok;
      new_word = pins.walk_valid && (!prev.walk_valid || prev.walk_ready);
      new_non_ok = new_word && pins.walk_data[29:27] != ST_OK &&
          pins.walk_data[29:27] != ST_SUMMARY;
      if (new_non_ok && !pins.fail)
        $fatal(
            1, "[cycle %0d] walker verdict %08h is not OK but fail is low", cycle, pins.walk_data
        );
      if (pins.fail && !prev.fail) begin
        if (!new_non_ok) $fatal(1, "[cycle %0d] fail rose without a non-OK walker verdict", cycle);
        fail_rises++;
      end
      while (clear_cycles.size() > 0 && clear_cycles[0] + 2 < cycle)
      void'(clear_cycles.pop_front());
      if (clear_cycles.size() > 0 && cycle == clear_cycles[0] + 2) begin
        if (pins.fail && !new_non_ok)
          $fatal(
              1,
              "[cycle %0d] fail still high after the CLEAR_FAIL taken in cycle %0d",
              cycle,
              clear_cycles[0]
          );
        if (!pins.fail) fail_clears++;
        void'(clear_cycles.pop_front());
      end else if (prev.fail && !pins.fail)
        $fatal(1, "[cycle %0d] fail fell with no CLEAR_FAIL taken two cycles before", cycle);
    endfunction

    function void run_checks(pins_t pins, longint unsigned cycle);
      bit verdict_taken_before;
      bit summary_before;
      verdict_taken_before = prev.walk_valid && prev.walk_ready;
      summary_before = verdict_taken_before && prev.walk_data[29:27] == ST_SUMMARY;
      // A SWAP taken earlier whose cmd_ready is not back: its request may be up in this cycle.
      swap_pending_hist = {swap_pending_hist[2:0], swap_outstanding && !pins.cmd_ready};
      if (pins.x_valid && !pins.busy) $fatal(1, "[cycle %0d] x_valid with busy low", cycle);
      if (pins.walk_valid && !pins.busy)
        $fatal(1, "[cycle %0d] walker verdict with busy low", cycle);

      // busy rises in the second cycle after an accepted RUN word.
      if (pins.busy && !prev.busy) begin
        if (!(run_pending && cycle == run_pending_cycle + 2))
          $fatal(1, "[cycle %0d] busy rose with no RUN taken two cycles before", cycle);
        in_run = 1;
        run_quiet = run_pending_quiet || run_pending_periodic;
        per_mode = run_pending_periodic;
        per_count = run_pending_count;
        per_stop = run_pending_stop;
        per_arm = cycle - 1;
        // period_tmr's active rose at the end of the arm strobe's cycle.
        per_active = per_mode;
        per_fall_set = 0;
        if (per_mode) begin
          per_runs = 1;
          per_starts.delete();
          per_starts.push_back(cycle - 1);
          if (expected_starts.size() > 0 && expected_starts.pop_front() != 0)
            $fatal(1, "[cycle %0d] the arm's RUN is expected to start with the arm", cycle);
        end
        remaining = run_pending_count;
        abort_seen = abort_pending;
        cancel_allowed = 0;
        summary_taken = 0;
        starts++;
      end
      if (run_pending && cycle >= run_pending_cycle + 2) begin
        run_pending   = 0;
        abort_pending = 0;
      end

      // A periodic check's busy falls in the cycle the registered rule gives after its end word.
      if (per_mode && per_fall_set && cycle == per_fall_due && pins.busy)
        $fatal(
            1,
            "[cycle %0d] busy still high after the periodic check's last word was taken in cycle %0d",
            cycle,
            last_take_cycle
        );
      // busy falls in the cycle after the RUN's last word is taken: its last verdict, or for
      // a quiet RUN its SUMMARY.
      if (!pins.busy && prev.busy && per_mode) begin
        if (!per_fall_set)
          $fatal(1, "[cycle %0d] busy fell with the periodic check not ended by a SUMMARY", cycle);
        if (cycle != per_fall_due)
          $fatal(
              1,
              "[cycle %0d] busy fell, but after the check's last word taken in cycle %0d it falls in cycle %0d",
              cycle,
              last_take_cycle,
              per_fall_due
          );
        in_run   = 0;
        gap_open = 0;
        per_mode = 0;
      end else if (!pins.busy && prev.busy) begin
        // After ABORT or a cancel at the boundary the walker spends the cycle the repeat could
        // have started in IDLE: busy falls one cycle later.
        if (!verdict_taken_before &&
            !((abort_seen || cancel_allowed) && !run_quiet && last_take_cycle + 2 == cycle))
          $fatal(1, "[cycle %0d] busy fell with no walker word taken in the cycle before", cycle);
        if (run_quiet && !summary_before)
          $fatal(1, "[cycle %0d] quiet RUN ended without its SUMMARY as the last word", cycle);
        // Outside a periodic check busy falls in the cycle after run_end.
        run_done_cycles.push_back(cycle - 1);
        if (!run_quiet && remaining != 0 && !abort_seen && !cancel_allowed)
          $fatal(
              1,
              "[cycle %0d] busy fell with %0d experiments of the RUN left and no ABORT or bank fault",
              cycle,
              remaining
          );
        in_run   = 0;
        gap_open = 0;
        per_mode = 0;
      end else if (verdict_taken_before && pins.busy) begin
        if (summary_before && !per_mode)
          $fatal(1, "[cycle %0d] busy still high after the SUMMARY was taken", cycle);
        if (!run_quiet && remaining == 0)
          $fatal(1, "[cycle %0d] busy still high after the RUN's last verdict was taken", cycle);
        gap_open = !(per_mode && (summary_before || remaining <= 0));
        gap_from = cycle - 1;
        gap_swap = swap_outstanding;
      end

      if (gap_open && (pins.x_valid || pins.walk_valid)) begin
        int gap;
        int limit;
        gap = int'(cycle - gap_from);
        gap_swap = gap_swap || swap_outstanding;
        // A root decided on but not entered shows its verdict one CHECK cycle after its x
        // would have been valid.
        limit = (gap_swap ? 3 : 2) + (pins.walk_valid ? 1 : 0);
        if (!(pins.walk_valid && pins.walk_data[29:27] == ST_SUMMARY)) begin
          gaps++;
          if (!pins.walk_valid) begin
            if (gap_swap) begin
              if (gap > worst_gap_swap) worst_gap_swap = gap;
            end else if (gap > worst_gap) worst_gap = gap;
          end
          if (gap > limit)
            $fatal(
                1,
                "[cycle %0d] next experiment's %s %0d cycles after the verdict was taken (target %0d)",
                cycle,
                pins.walk_valid ? "verdict" : "x valid",
                gap,
                limit
            );
        end
        gap_open = 0;
      end

      if (walk_at.size() > 0) begin
        if (pins.walk_valid && (!prev.walk_valid || prev.walk_ready)) begin
          if (cycle != walk_at[0])
            $fatal(
                1,
                "[cycle %0d] walker word %08h first valid here, expected in cycle %0d",
                cycle,
                pins.walk_data,
                walk_at[0]
            );
          void'(walk_at.pop_front());
        end else if (cycle >= walk_at[0])
          $fatal(1, "[cycle %0d] no new walker word in cycle %0d", cycle, walk_at[0]);
      end

      if (pins.walk_valid && pins.walk_ready) begin
        if (!in_run) $fatal(1, "[cycle %0d] verdict taken outside a RUN", cycle);
        last_take_cycle = cycle;
        if (pins.walk_data[29:27] == ST_BANK_ERROR) cancel_allowed = 1;
        if (per_mode && pins.walk_data[29:27] == ST_SUMMARY)
          periodic_summary_taken(pins.walk_data, cycle);
        if (pins.walk_data[29:27] != ST_SUMMARY) begin
          remaining--;
          if (remaining < 0) $fatal(1, "[cycle %0d] more verdicts than the RUN count", cycle);
        end
      end

      if (swap_outstanding && cycle > swap_cycle + 1 && pins.cmd_ready) swap_outstanding = 0;
      if (pins.cmd_valid && pins.cmd_ready) begin
        case (pins.cmd_data[31:28])
          OPC_RUN:
          if (!pins.busy && !run_pending && !in_run) begin
            run_pending = 1;
            run_pending_cycle = cycle;
            run_pending_count = int'(pins.cmd_data[7:0]);
            run_pending_quiet = pins.cmd_data[F_QUIET_BIT];
            run_pending_periodic = pins.cmd_data[F_PERIODIC_BIT];
            run_pending_stop = pins.cmd_data[F_STOP_BIT];
            per_abort_seen = 0;
          end
          OPC_ABORT: begin
            if (in_run) abort_seen = 1;
            if (run_pending) abort_pending = 1;
            // Its strobe is in the next cycle; the check's first one is what ends it.
            if ((in_run || run_pending) && !per_abort_seen) begin
              per_abort_seen   = 1;
              per_abort_strobe = cycle + 1;
            end
          end
          OPC_SWAP: begin
            swap_outstanding = 1;
            swap_cycle = cycle;
          end
          OPC_VALIDATE: if (pins.cmd_data[F_ACTIVE_BIT] && in_run) cancel_allowed = 1;
          OPC_EXT:
          if (pins.cmd_data[F_SUB_LSB+:F_SUB_W] == SUB_CLEAR_FAIL) clear_cycles.push_back(cycle);
          default: ;
        endcase
      end
    endfunction

    function void tick(pins_t pins, longint unsigned cycle);
      if (have_prev && !prev.rst_n) begin
        reset_checks(pins, cycle);
        reset_seen = 1;
      end
      if (!pins.rst_n) begin
        reset_state();
      end else if (reset_seen) begin
        // Counted and failed at the end, so one wrong cycle does not hide later findings.
        if (!pins.y_ready) begin
          if (y_ready_low_cycles == 0)
            $display("ERROR: [cycle %0d] y_ready low out of reset (rst_n high)", cycle);
          y_ready_low_cycles++;
        end
        step_checks(pins, cycle);
        if (prev.rst_n) begin
          fail_checks(pins, cycle);
          run_checks(pins, cycle);
        end
      end
      prev = pins;
      have_prev = 1;
    endfunction

    function void final_check();
      if (walk_at.size() != 0)
        $fatal(1, "%0d walker words expected by walkat never came", walk_at.size());
      if (expected_starts.size() != 0)
        $fatal(
            1, "%0d periodic RUN starts expected by the case never came", expected_starts.size()
        );
      if (y_ready_low_cycles != 0)
        $fatal(1, "y_ready was low in %0d cycles out of reset", y_ready_low_cycles);
    endfunction

    function void report();
      $display(
          "walker: %0d RUN starts, %0d experiments (%0d OK hidden by quiet RUNs), %0d SUMMARY words, %0d BANK_ERROR, %0d x timeouts, %0d response timeouts",
          starts, experiments, hidden_ok, summaries, bank_errors, timeouts_x, timeouts_y);
      $display("walker: fail rose %0d times, cleared by CLEAR_FAIL %0d times", fail_rises,
               fail_clears);
      if (worst_gap >= 0)
        $display("walker: verdict taken to next x: worst %0d cycles (target 2)", worst_gap);
      if (worst_gap_swap >= 0)
        $display(
            "walker: verdict taken to next x with a swap pending: worst %0d cycles (target 3)",
            worst_gap_swap
        );
      $display("walker: %0d repeats measured", gaps);
      if (per_starts.size() > 1) begin
        longint unsigned low;
        longint unsigned high;
        low  = per_starts[1] - per_starts[0];
        high = low;
        for (int i = 2; i < per_starts.size(); i++) begin
          if (per_starts[i] - per_starts[i-1] < low) low = per_starts[i] - per_starts[i-1];
          if (per_starts[i] - per_starts[i-1] > high) high = per_starts[i] - per_starts[i-1];
        end
        $display("periodic: last check %0d RUNs, start to start %0d..%0d cycles",
                 per_starts.size(), low, high);
      end
    endfunction
  endclass

endpackage

// tb_port_checker_pkg: per-cycle checks of what the pins show: reset values, y_ready, busy
// against the RUNs taken, and every walker step (x valid/ready with its only withdrawal at
// TIMEOUT, the response window, the next x or the verdict one cycle after a response).
package tb_port_checker_pkg;
  import twig_seq_pkg::*;
  import tb_common_pkg::*;

  typedef enum {
    P_IDLE,       // no step in flight, no verdict held
    P_WAIT_X,     // x valid, not yet taken
    P_WAIT_Y,     // x taken, waiting for the response
    P_RESPONDED,  // response accepted in the previous cycle
    P_VERDICT     // verdict valid towards res_tx, not yet taken
  } phase_e;

  class tb_port_checker;
    pins_t prev;
    bit have_prev;
    bit reset_seen;

    // RUN and busy.
    bit run_pending;
    longint unsigned run_pending_cycle;
    int run_pending_count;
    bit abort_pending;
    bit in_run;
    int remaining;
    bit abort_seen;

    // SWAP taken and cmd_ready not yet back: a swap may be pending at the boundary.
    bit swap_outstanding;
    longint unsigned swap_cycle;

    // Walker step.
    phase_e phase;
    longint unsigned step_start;
    int steps_in_experiment;

    // Verdict taken to the next experiment's first x (or verdict, for BUDGET at the root).
    bit gap_open;
    longint unsigned gap_from;
    bit gap_swap;
    int worst_gap;
    int worst_gap_swap;
    int unsigned gaps;
    int unsigned starts;
    int unsigned experiments;
    int unsigned timeouts_x;
    int unsigned timeouts_y;
    int unsigned y_ready_low_cycles;

    function new();
      have_prev = 0;
      reset_seen = 0;
      worst_gap = -1;
      worst_gap_swap = -1;
      gaps = 0;
      starts = 0;
      experiments = 0;
      timeouts_x = 0;
      timeouts_y = 0;
      y_ready_low_cycles = 0;
      reset_state();
    endfunction

    function void reset_state();
      run_pending = 0;
      abort_pending = 0;
      in_run = 0;
      remaining = 0;
      abort_seen = 0;
      swap_outstanding = 0;
      phase = P_IDLE;
      steps_in_experiment = 0;
      gap_open = 0;
    endfunction

    // A verdict leaves the walker: it must be a walker status, count the symbols taken, and
    // a TIMEOUT only where the pins show one.
    function void verdict_valid(logic [31:0] word, bit is_timeout, longint unsigned cycle);
      if (word[31:30] != RTYPE_VERDICT || word[29:27] > ST_BUDGET)
        $fatal(1, "[cycle %0d] walker word %08h is not a walker verdict", cycle, word);
      if (is_timeout != (word[29:27] == ST_TIMEOUT))
        $fatal(
            1,
            "[cycle %0d] walker verdict %08h, the pins show %s",
            cycle,
            word,
            is_timeout ? "a TIMEOUT" : "no TIMEOUT"
        );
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
      phase = P_VERDICT;
    endfunction

    function void x_presented(pins_t pins, longint unsigned cycle);
      if (pins.x_ready) begin
        steps_in_experiment++;
        phase = P_WAIT_Y;
      end else phase = P_WAIT_X;
    endfunction

    function void step_checks(pins_t pins, longint unsigned cycle);
      longint unsigned t;
      t = cycle - step_start + 1;
      if (phase == P_VERDICT && prev.walk_valid && prev.walk_ready) phase = P_IDLE;
      case (phase)
        P_IDLE: begin
          if (pins.walk_valid) begin
            // No symbol applied: only BUDGET at the root ends an experiment that way.
            if (pins.walk_data !== make_verdict(ST_BUDGET, '0, '0, '0))
              $fatal(
                  1, "[cycle %0d] walker verdict %08h with no symbol applied", cycle, pins.walk_data
              );
            verdict_valid(pins.walk_data, 0, cycle);
          end else if (pins.x_valid) begin
            step_start = cycle;
            x_presented(pins, cycle);
          end
        end
        P_WAIT_X: begin
          if (!pins.x_valid) begin
            if (t != TIMEOUT_CYC + 1)
              $fatal(
                  1,
                  "[cycle %0d] x_valid withdrawn after %0d cycles, only allowed after TIMEOUT_CYC=%0d",
                  cycle,
                  t - 1,
                  TIMEOUT_CYC
              );
            if (!pins.walk_valid)
              $fatal(1, "[cycle %0d] x timed out but no verdict follows in the next cycle", cycle);
            timeouts_x++;
            verdict_valid(pins.walk_data, 1, cycle);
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
            if (t > TIMEOUT_CYC)
              $fatal(
                  1,
                  "[cycle %0d] x_valid held for %0d cycles without x_ready, beyond TIMEOUT_CYC",
                  cycle,
                  t
              );
            x_presented(pins, cycle);
          end
        end
        P_WAIT_Y: begin
          if (pins.x_valid)
            $fatal(1, "[cycle %0d] x_valid while the response is still awaited", cycle);
          if (t == TIMEOUT_CYC + 1) begin
            // Nothing accepted up to t = TIMEOUT_CYC: the TIMEOUT verdict is registered then.
            if (!pins.walk_valid)
              $fatal(1, "[cycle %0d] no response by t=TIMEOUT_CYC but no TIMEOUT verdict", cycle);
            timeouts_y++;
            verdict_valid(pins.walk_data, 1, cycle);
          end else begin
            if (pins.walk_valid)
              $fatal(
                  1,
                  "[cycle %0d] walker verdict %08h while waiting for the response (t=%0d)",
                  cycle,
                  pins.walk_data,
                  t
              );
            if (pins.y_valid && pins.y_ready) phase = P_RESPONDED;
          end
        end
        P_RESPONDED: begin
          if (pins.walk_valid && pins.x_valid)
            $fatal(1, "[cycle %0d] x valid and verdict at once", cycle);
          if (pins.walk_valid) verdict_valid(pins.walk_data, 0, cycle);
          else if (pins.x_valid) begin
            step_start = cycle;
            x_presented(pins, cycle);
          end else
            $fatal(
                1,
                "[cycle %0d] neither the next x nor a verdict in the cycle after the response",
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
          pins.lin_alarm || pins.busy)
        $fatal(
            1,
            "[cycle %0d] after reset: cmd_ready=%0d res_valid=%0d x_valid=%0d lin_rec_valid=%0d lin_alarm=%0d busy=%0d",
            cycle,
            pins.cmd_ready,
            pins.res_valid,
            pins.x_valid,
            pins.lin_rec_valid,
            pins.lin_alarm,
            pins.busy
        );
    endfunction

    function void run_checks(pins_t pins, longint unsigned cycle);
      bit verdict_taken_before;
      verdict_taken_before = prev.walk_valid && prev.walk_ready;
      if (pins.x_valid && !pins.busy) $fatal(1, "[cycle %0d] x_valid with busy low", cycle);
      if (pins.walk_valid && !pins.busy)
        $fatal(1, "[cycle %0d] walker verdict with busy low", cycle);

      // busy rises in the second cycle after an accepted RUN word, with its first x (or its
      // verdict) in the same cycle.
      if (pins.busy && !prev.busy) begin
        if (!(run_pending && cycle == run_pending_cycle + 2))
          $fatal(1, "[cycle %0d] busy rose with no RUN taken two cycles before", cycle);
        in_run = 1;
        remaining = run_pending_count;
        abort_seen = abort_pending;
        starts++;
        if (!pins.x_valid && !pins.walk_valid)
          $fatal(
              1,
              "[cycle %0d] RUN taken in cycle %0d: no x valid two cycles later",
              cycle,
              run_pending_cycle
          );
      end
      if (run_pending && cycle >= run_pending_cycle + 2) begin
        run_pending   = 0;
        abort_pending = 0;
      end

      // busy falls in the cycle after the RUN's last verdict is taken.
      if (!pins.busy && prev.busy) begin
        if (!verdict_taken_before)
          $fatal(1, "[cycle %0d] busy fell with no verdict taken in the cycle before", cycle);
        if (remaining != 0 && !abort_seen)
          $fatal(
              1,
              "[cycle %0d] busy fell with %0d experiments of the RUN left and no ABORT",
              cycle,
              remaining
          );
        in_run   = 0;
        gap_open = 0;
      end else if (verdict_taken_before && pins.busy) begin
        if (remaining == 0)
          $fatal(1, "[cycle %0d] busy still high after the RUN's last verdict was taken", cycle);
        gap_open = 1;
        gap_from = cycle - 1;
        gap_swap = swap_outstanding;
      end

      if (gap_open && (pins.x_valid || pins.walk_valid)) begin
        int gap;
        gap = int'(cycle - gap_from);
        gap_swap = gap_swap || swap_outstanding;
        gaps++;
        if (gap_swap) begin
          if (gap > worst_gap_swap) worst_gap_swap = gap;
        end else if (gap > worst_gap) worst_gap = gap;
        if (gap > (gap_swap ? 3 : 2))
          $fatal(
              1,
              "[cycle %0d] next experiment's x valid %0d cycles after the verdict was taken (target %0d)",
              cycle,
              gap,
              gap_swap ? 3 : 2
          );
        gap_open = 0;
      end

      if (pins.walk_valid && pins.walk_ready) begin
        if (!in_run) $fatal(1, "[cycle %0d] verdict taken outside a RUN", cycle);
        remaining--;
        if (remaining < 0) $fatal(1, "[cycle %0d] more verdicts than the RUN count", cycle);
      end

      if (swap_outstanding && cycle > swap_cycle + 1 && pins.cmd_ready) swap_outstanding = 0;
      if (pins.cmd_valid && pins.cmd_ready) begin
        case (pins.cmd_data[31:28])
          OPC_RUN:
          if (!pins.busy && !run_pending && !in_run) begin
            run_pending = 1;
            run_pending_cycle = cycle;
            run_pending_count = int'(pins.cmd_data[7:0]);
          end
          OPC_ABORT: begin
            if (in_run) abort_seen = 1;
            if (run_pending) abort_pending = 1;
          end
          OPC_SWAP: begin
            swap_outstanding = 1;
            swap_cycle = cycle;
          end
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
        if (prev.rst_n) begin
          step_checks(pins, cycle);
          run_checks(pins, cycle);
        end else begin
          // First cycle out of reset: nothing in flight.
          step_checks(pins, cycle);
        end
      end
      prev = pins;
      have_prev = 1;
    endfunction

    function void final_check();
      if (y_ready_low_cycles != 0)
        $fatal(1, "y_ready was low in %0d cycles out of reset", y_ready_low_cycles);
    endfunction

    function void report();
      $display("walker: %0d RUN starts, %0d experiments, %0d x timeouts, %0d response timeouts",
               starts, experiments, timeouts_x, timeouts_y);
      if (worst_gap >= 0)
        $display("walker: verdict taken to next x: worst %0d cycles (target 2)", worst_gap);
      if (worst_gap_swap >= 0)
        $display(
            "walker: verdict taken to next x with a swap pending: worst %0d cycles (target 3)",
            worst_gap_swap
        );
      $display("walker: %0d repeats measured", gaps);
    endfunction
  endclass

endpackage

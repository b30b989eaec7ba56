// tb_irq_check_pkg: the bench's model of irq_ctl (doc/spec.rst, "irq_ctl"): nine sticky status
// bits set by the events the pins and result streams show, cleared by IRQ_CLEAR, under the mask
// of IRQ_MASK; irq is checked in every cycle. Where the spec fixes an event's cycle only to
// within one cycle of what the pins show, the bit may be either in that cycle.
package tb_irq_check_pkg;
  import twig_seq_pkg::*;
  import tb_common_pkg::*;

  typedef struct {
    int bit_index;
    longint unsigned from_cycle;  // the status bit may show from this cycle
    longint unsigned to_cycle;  // and shows by this one
  } irq_event_t;

  // An experiment's end as the port checker sees it: the cycle its verdict is (or, an OK of a
  // quiet RUN, would have been) valid towards res_tx, and its status.
  typedef struct {
    longint unsigned cycle;
    logic [2:0] status;
  } exp_end_t;

  class tb_irq_check;
    pins_t prev;
    bit have_prev;
    bit certain[IRQ_N];
    bit maybe[IRQ_N];
    logic [IRQ_N-1:0] mask;
    irq_event_t events[$];
    // Strobes of commands taken, applied at the edge after their strobe cycle.
    logic [IRQ_N-1:0] clear_at[longint unsigned];
    logic [IRQ_N-1:0] mask_at[longint unsigned];
    // TRACE_MODE strobes (cycle, mode), for the TRACE source.
    longint unsigned mode_cycles[$];
    logic [1:0] mode_values[$];
    logic [1:0] trace_mode;
    bit frozen;
    exp_end_t ends[$];
    // RUN ends after which no check is active (the cycle of run_end), from the port checker.
    longint unsigned run_dones[$];
    // Periodic check: the arm strobe's cycle and the period then (periodwait counts from them),
    // the grid of period starts (each reloads the counter from the period register as it is in
    // that cycle), and the period starts the case says are overruns.
    bit periodic;
    longint unsigned arm_cycle;
    int unsigned period;
    longint unsigned next_start;
    bit overrun_plan_given;
    bit overrun_plan[int];
    int unsigned grid_index;
    // The period register: its value, and SET_PERIOD values with the cycle they hold from (the
    // strobe acts at the end of the cycle after the word).
    int unsigned period_reg;
    longint unsigned period_from[$];
    int unsigned period_values[$];
    // Figures.
    int unsigned checked_cycles;
    int unsigned high_cycles;
    int unsigned sets[IRQ_N];
    int unsigned clears;

    function new();
      have_prev = 0;
      checked_cycles = 0;
      high_cycles = 0;
      clears = 0;
      foreach (sets[b]) sets[b] = 0;
      overrun_plan_given = 0;
      reset_state();
    endfunction

    function void reset_state();
      foreach (certain[b]) begin
        certain[b] = 0;
        maybe[b]   = 0;
      end
      mask = '0;
      events.delete();
      clear_at.delete();
      mask_at.delete();
      mode_cycles.delete();
      mode_values.delete();
      arm_cycle = 0;
      period = 0;
      trace_mode = TRACE_OFF;
      frozen = 0;
      ends.delete();
      run_dones.delete();
      periodic   = 0;
      period_reg = (1 << 24) - 1;
      period_from.delete();
      period_values.delete();
    endfunction

    // The period register in `cycle`, with the SET_PERIODs up to `cycle` applied.
    function int unsigned period_in(longint unsigned cycle);
      int unsigned value;
      value = period_reg;
      foreach (period_from[i]) if (period_from[i] <= cycle) value = period_values[i];
      return value;
    endfunction

    function void add(int bit_index, longint unsigned from_cycle, longint unsigned to_cycle);
      irq_event_t event_item;
      event_item.bit_index  = bit_index;
      event_item.from_cycle = from_cycle;
      event_item.to_cycle   = to_cycle;
      events.push_back(event_item);
      sets[bit_index]++;
    endfunction

    // The case's plan of which period starts (1 = the first after the arm) are overruns.
    function void plan_overruns(int indices[$]);
      overrun_plan.delete();
      foreach (indices[i]) overrun_plan[indices[i]] = 1;
      overrun_plan_given = 1;
    endfunction

    // ------------------------------------------------------------ events seen in cycle c
    function void collect(pins_t pins, longint unsigned cycle);
      bit new_walk;
      bit new_cmd;
      new_walk = pins.walk_valid && (!prev.walk_valid || prev.walk_ready);
      new_cmd  = pins.cmd_word_valid && (!prev.cmd_word_valid || prev.cmd_word_ready);
      // A verdict made at the end of c-1 is valid from c, with fail; the strobe is that edge.
      if (new_walk && pins.walk_data[31:30] == RTYPE_VERDICT &&
          pins.walk_data[29:27] != ST_OK && pins.walk_data[29:27] != ST_SUMMARY) begin
        add(IRQ_VERDICT, cycle, cycle);
        if (pins.walk_data[29:27] == ST_BANK_ERROR) add(IRQ_BANK_ERROR, cycle, cycle);
      end
      if (new_cmd && pins.cmd_word_data[31:28] == {RTYPE_ERROR, 2'b00})
        add(IRQ_ERROR, cycle, cycle);
      // The VALIDATE report is loaded at or after the validator's done: the bit shows in the
      // report's first cycle, or one cycle before it.
      if (new_cmd && pins.cmd_word_data[31:30] == RTYPE_REPORT &&
          pins.cmd_word_data[29:27] == 3'd0) begin
        add(IRQ_VALIDATE_DONE, cycle - 1, cycle);
        if (!pins.cmd_word_data[26] &&
            (pins.cmd_word_data[23:20] == 4'd5 || pins.cmd_word_data[23:20] == 4'd6))
          add(IRQ_BANK_ERROR, cycle - 1, cycle);
      end
      if (pins.lin_alarm && !prev.lin_alarm) add(IRQ_LIN_ALARM, cycle + 1, cycle + 1);
      // A failing period's RUN ends when its SUMMARY is taken (run_end at that edge).
      if (periodic && pins.walk_valid && pins.walk_ready && pins.walk_data[29:27] == ST_SUMMARY &&
          pins.walk_data[18:11] != '0)
        add(IRQ_PERIOD_FAIL, cycle + 1, cycle + 2);
      // The register holds a SET_PERIOD's value from here on.
      while (period_from.size() > 0 && period_from[0] <= cycle) begin
        void'(period_from.pop_front());
        period_reg = period_values.pop_front();
      end
      // Period starts of an active check: a SET_PERIOD moves the grid from the next start on.
      if (periodic && cycle == next_start) begin
        grid_index++;
        next_start = cycle + period_reg;
        if (!overrun_plan_given) add(IRQ_OVERRUN, cycle + 1, cycle + 1000000000);
        else if (overrun_plan.exists(int'(grid_index))) add(IRQ_OVERRUN, cycle + 1, cycle + 2);
      end
      // A RUN's end after which no check is active (run_end in cycle r): RUN_DONE from
      // period_tmr at that edge or the next, so the bit shows from r+1 or r+2.
      while (run_dones.size() > 0) begin
        longint unsigned run_end;
        run_end = run_dones.pop_front();
        add(IRQ_RUN_DONE, run_end + 1, run_end + 2);
        periodic = 0;
      end
      // Experiments that ended: trace_buf keeps one at the edge of exp_end (the cycle after the
      // verdict is made) and raises TRACE then or one cycle later.
      while (ends.size() > 0) begin
        exp_end_t ended;
        bit keep;
        ended = ends.pop_front();
        // A re-arm at the edge of exp_end comes first.
        while (mode_cycles.size() > 0 && mode_cycles[0] <= ended.cycle) begin
          void'(mode_cycles.pop_front());
          trace_mode = mode_values.pop_front();
          frozen = 0;
        end
        case (trace_mode)
          TRACE_OFF: keep = 0;
          TRACE_FIRST_FAIL: keep = ended.status != ST_OK && !frozen;
          TRACE_LAST_FAIL: keep = ended.status != ST_OK;
          default: keep = 1;
        endcase
        if (keep && trace_mode == TRACE_FIRST_FAIL) frozen = 1;
        if (keep) add(IRQ_TRACE, ended.cycle + 1, ended.cycle + 2);
      end
      // Commands taken in c: their strobes are in c+1 and act at the end of c+1.
      if (pins.cmd_valid && pins.cmd_ready && pins.cmd_data[31:28] == OPC_EXT) begin
        case (pins.cmd_data[27:24])
          SUB_IRQ_MASK:
          if (pins.cmd_data[15:IRQ_N] == '0) mask_at[cycle+2] = pins.cmd_data[IRQ_N-1:0];
          SUB_IRQ_CLEAR:
          if (pins.cmd_data[15:IRQ_N] == '0) clear_at[cycle+2] = pins.cmd_data[IRQ_N-1:0];
          SUB_TRACE_MODE: begin
            mode_cycles.push_back(cycle + 1);
            mode_values.push_back(pins.cmd_data[1:0]);
          end
          SUB_SET_PERIOD:
          if (pins.cmd_data[23:0] >= 24'd64) begin
            period_from.push_back(cycle + 2);
            period_values.push_back(int'(pins.cmd_data[23:0]));
          end
          default: ;
        endcase
      end
      if (pins.cmd_valid && pins.cmd_ready && pins.cmd_data[31:28] == OPC_RUN &&
          pins.cmd_data[F_PERIODIC_BIT] && !pins.busy && !periodic) begin
        // Armed if accepted: busy rises in c+2. The arm strobe is in c+1, which loads the
        // counter from the period register as it is then.
        arm_cycle = cycle + 1;
        period = period_in(arm_cycle);
        next_start = arm_cycle + period;
        grid_index = 0;
      end
      if (pins.busy && !prev.busy && arm_cycle + 1 == cycle && period > 0) periodic = 1;
    endfunction

    // ------------------------------------------------------------ the check of cycle c
    function void check_cycle(logic irq, longint unsigned cycle);
      bit low_bound;
      bit high_bound;
      irq_event_t kept_events[$];
      if (clear_at.exists(cycle)) begin
        logic [IRQ_N-1:0] bits;
        bits = clear_at[cycle];
        clear_at.delete(cycle);
        clears++;
        // An event at the clear's edge or later stays; one that may have come before it or at
        // it leaves its bit unknown; anything older is cleared.
        for (int b = 0; b < IRQ_N; b++)
        if (bits[b]) begin
          certain[b] = 0;
          maybe[b]   = 0;
        end
        foreach (events[i]) begin
          if (!bits[events[i].bit_index] || events[i].from_cycle >= cycle)
            kept_events.push_back(events[i]);
          else if (events[i].to_cycle >= cycle) maybe[events[i].bit_index] = 1;
        end
        events = kept_events;
        kept_events.delete();
      end
      if (mask_at.exists(cycle)) begin
        mask = mask_at[cycle];
        mask_at.delete(cycle);
      end
      foreach (events[i]) begin
        if (events[i].to_cycle <= cycle) begin
          certain[events[i].bit_index] = 1;
          maybe[events[i].bit_index]   = 0;
        end else kept_events.push_back(events[i]);
      end
      events = kept_events;
      low_bound = 0;
      high_bound = 0;
      for (int b = 0; b < IRQ_N; b++) begin
        bit possible;
        possible = certain[b] || maybe[b];
        foreach (events[i])
        if (events[i].bit_index == b && events[i].from_cycle <= cycle) possible = 1;
        if (mask[b] && certain[b]) low_bound = 1;
        if (mask[b] && possible) high_bound = 1;
      end
      checked_cycles++;
      if (irq) high_cycles++;
      if (irq !== 1'b1 && low_bound)
        $fatal(
            1,
            "[cycle %0d] irq low, but a status bit under the mask %03h is set (%s)",
            cycle,
            mask,
            status_str()
        );
      if (irq !== 1'b0 && !high_bound)
        $fatal(
            1,
            "[cycle %0d] irq high, but no status bit under the mask %03h can be set (%s)",
            cycle,
            mask,
            status_str()
        );
    endfunction

    function string status_str();
      string text;
      text = "status";
      for (int b = 0; b < IRQ_N; b++) text = {text, certain[b] ? "1" : (maybe[b] ? "?" : "0")};
      return $sformatf("%s (bit 0 first), %0d events pending", text, events.size());
    endfunction

    // Called every cycle with that cycle's pins: events are collected first, then the previous
    // cycle is checked, as an event's earliest cycle may be one before the pins show it.
    function void tick(pins_t pins, longint unsigned cycle);
      if (!pins.rst_n) begin
        reset_state();
        prev = pins;
        have_prev = 0;
        return;
      end
      if (have_prev) begin
        collect(pins, cycle);
        check_cycle(prev.irq, cycle - 1);
      end else if (pins.irq !== 1'b0) $fatal(1, "[cycle %0d] irq not low out of reset", cycle);
      prev = pins;
      have_prev = 1;
    endfunction

    function void report();
      $display(
          "irq: checked in %0d cycles, high in %0d; events VERDICT %0d BANK_ERROR %0d LIN_ALARM %0d PERIOD_FAIL %0d OVERRUN %0d TRACE %0d ERROR %0d VALIDATE_DONE %0d RUN_DONE %0d; %0d clears",
          checked_cycles, high_cycles, sets[0], sets[1], sets[2], sets[3], sets[4], sets[5],
          sets[6], sets[7], sets[8], clears);
    endfunction
  endclass

endpackage

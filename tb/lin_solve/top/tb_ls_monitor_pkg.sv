// tb_ls_monitor_pkg: everything the top-level bench checks from the pins. The scoreboard of
// expected result words (operation words and replies, each class in order, with their due
// cycles and targets), the SOLVE group back to back, res valid/ready, reset values, busy against
// the operations taken and cmd_ready against the replies due (doc/lin_solve.rst, "Command
// flow"); it also drives res_ready with random back-pressure or holds it low up to a given cycle.
package tb_ls_monitor_pkg;
  import tb_ls_common_pkg::*;

  // One expected result word and what the case says about its timing.
  class tb_ls_expect;
    logic [31:0] word;
    int line;
    longint valid_at;  // cycle it must first be valid in, -1: any
    int target_limit;  // SOLVE header: at most this many cycles after the SOLVE, -1: none
    longint target_ref;  // the cycle the SOLVE was taken
    int target_t;
    int target_m;
    int target_n;
    bit measure_capture;
    longint capture_ref;  // the cycle the CAPTURE was taken

    function new(logic [31:0] word, int line);
      this.word = word;
      this.line = line;
      valid_at = -1;
      target_limit = -1;
      measure_capture = 0;
    endfunction
  endclass

  class tb_ls_monitor;
    tb_ls_drive drive;
    tb_ls_expect op_q[$];
    tb_ls_expect reply_q[$];
    int resstall_percent;
    longint res_low_until;  // res_ready low in every cycle before this one, -1: no such hold

    pins_t prev;
    bit have_prev;
    bit started;  // the first reset is over: every rule applies
    longint first_valid;  // cycle the word on res became valid
    bit busy_expected;
    bit reply_due;  // a reply command was taken and its reply is not yet valid on res
    longint reply_cmd_cycle;
    bit in_group;  // a HEADER was taken and FINAL_VALUE not yet
    int group_next;  // type of the next group word
    bit lin_history[longint];  // cycles with lin_valid high

    longint unsigned checked_words;
    longint unsigned dropped_words;
    longint unsigned resets;
    int targets_measured;
    int worst_target_margin;
    int captures_measured;

    function new(tb_ls_drive drive);
      this.drive = drive;
      resstall_percent = 0;
      res_low_until = -1;
      have_prev = 0;
      started = 0;
      busy_expected = 0;
      reply_due = 0;
      in_group = 0;
      checked_words = 0;
      dropped_words = 0;
      resets = 0;
      targets_measured = 0;
      worst_target_margin = 1 << 30;
      captures_measured = 0;
    endfunction

    function int unsigned outstanding();
      return op_q.size() + reply_q.size();
    endfunction

    function string pending_str();
      string text;
      text = $sformatf("%0d operation and %0d reply words due", op_q.size(), reply_q.size());
      if (op_q.size() > 0) text = {text, $sformatf(", next %08h", op_q[0].word)};
      if (reply_q.size() > 0) text = {text, $sformatf(", next reply %08h", reply_q[0].word)};
      return text;
    endfunction

    function void add(tb_ls_expect item);
      if (is_operation_word(item.word)) op_q.push_back(item);
      else if (is_reply_word(item.word)) reply_q.push_back(item);
      else $fatal(1, "case line %0d: %08h is no result word", item.line, item.word);
    endfunction

    function tb_ls_expect last_operation();
      if (op_q.size() == 0) return null;
      return op_q[$];
    endfunction

    // A reset loses every word in flight and every operation.
    function void drop_all();
      dropped_words += outstanding();
      op_q.delete();
      reply_q.delete();
      busy_expected = 0;
      reply_due = 0;
      in_group = 0;
    endfunction

    function void fail(longint cycle, string msg);
      $fatal(1, "[cycle %0d] %s", cycle, msg);
    endfunction

    // ------------------------------------------------------------ one cycle
    function void tick(pins_t pins, longint cycle);
      bit new_word;
      if (pins.lin_valid === 1'b1) lin_history[cycle] = 1;
      if (pins.rst_n !== 1'b1) begin
        if (started && have_prev && prev.rst_n === 1'b1) resets++;
        drop_all();
        prev = pins;
        have_prev = 1;
        started = 1;
        drive.res_ready = next_res_ready(cycle + 1);
        return;
      end
      if (!started) begin
        prev = pins;
        have_prev = 1;
        drive.res_ready = next_res_ready(cycle + 1);
        return;
      end
      if ($isunknown(pins.cmd_ready) || $isunknown(pins.res_valid) || $isunknown(pins.busy))
        fail(cycle, "X on cmd_ready, res_valid or busy");
      if (pins.res_valid && $isunknown(pins.res_data)) fail(cycle, "X on res_data while valid");
      // The first cycle out of reset shows the reset values of the registered outputs.
      if (prev.rst_n !== 1'b1) begin
        if (pins.res_valid || pins.busy || !pins.cmd_ready)
          fail(cycle, $sformatf(
               "after reset: res_valid=%0d busy=%0d cmd_ready=%0d, expected 0 0 1",
               pins.res_valid,
               pins.busy,
               pins.cmd_ready
               ));
      end
      // res: a word not taken stays, unchanged.
      new_word = pins.res_valid && !(prev.rst_n === 1'b1 && prev.res_valid && !prev.res_ready);
      if (prev.rst_n === 1'b1 && prev.res_valid && !prev.res_ready) begin
        if (!pins.res_valid) fail(cycle, "res_valid dropped before the word was taken");
        if (pins.res_data !== prev.res_data)
          fail(cycle, $sformatf(
               "res_data changed from %08h to %08h while not taken", prev.res_data, pins.res_data));
      end
      if (new_word) first_valid = cycle;
      if (in_group && !pins.res_valid) fail(cycle, "gap on res inside a SOLVE group");
      // cmd_ready is low from the cycle after a reply command until its reply is valid.
      if (reply_due) begin
        if (new_word && is_reply_word(pins.res_data)) begin
          if (cycle < reply_cmd_cycle + 2)
            fail(cycle, "reply valid in the cycle after its command: too early");
          if (!pins.cmd_ready) fail(cycle, "cmd_ready still low when the reply is valid on res");
          reply_due = 0;
        end else if (pins.cmd_ready) fail(cycle, "cmd_ready high while a reply is still due");
      end else if (!pins.cmd_ready) fail(cycle, "cmd_ready low with no reply due");
      if (pins.busy !== busy_expected)
        fail(cycle, $sformatf("busy=%0d, expected %0d (%s)", pins.busy, busy_expected, pending_str()
             ));
      // Commands taken in this cycle (the kind is what the host drove with the word).
      if (pins.cmd_valid && pins.cmd_ready) begin
        if (drive.cmd_kind == "r") begin
          reply_due = 1;
          reply_cmd_cycle = cycle;
        end else if (drive.cmd_kind == "o") begin
          if (busy_expected) fail(cycle, "case: an operation taken while busy");
          busy_expected = 1;
        end
      end
      if (pins.res_valid && pins.res_ready) take(pins.res_data, cycle);
      prev = pins;
      drive.res_ready = next_res_ready(cycle + 1);
    endfunction

    // res_ready for cycle `upcoming`: held low before res_low_until, else resstall's rule.
    function bit next_res_ready(longint upcoming);
      if (upcoming < res_low_until) return 0;
      return resstall_percent == 0 || $urandom_range(99, 0) >= resstall_percent;
    endfunction

    // One word taken on res.
    function void take(logic [31:0] word, longint cycle);
      tb_ls_expect item;
      int kind;
      kind = int'(word[31:28]);
      if (is_operation_word(word)) begin
        if (op_q.size() == 0)
          fail(cycle, $sformatf("unexpected operation word %08h (%s)", word, word_str(word)));
        item = op_q.pop_front();
      end else if (is_reply_word(word)) begin
        if (reply_q.size() == 0)
          fail(cycle, $sformatf("unexpected reply %08h (%s)", word, word_str(word)));
        item = reply_q.pop_front();
      end else fail(cycle, $sformatf("res word %08h of no result type", word));
      if (word !== item.word)
        fail(cycle, $sformatf(
             "res word %08h (%s), expected %08h (%s), case line %0d",
             word,
             word_str(
                 word
             ),
             item.word,
             word_str(
                 item.word
             ),
             item.line
             ));
      if (item.valid_at >= 0 && first_valid != item.valid_at)
        fail(cycle, $sformatf(
             "%s valid from cycle %0d, the specification's timing gives %0d (case line %0d)",
             word_str(
                 word
             ),
             first_valid,
             item.valid_at,
             item.line
             ));
      // The SOLVE group: HEADER, INIT_MASK, INIT_VALUE, FINAL_MASK, FINAL_VALUE, nothing between.
      if (in_group) begin
        if (kind != group_next)
          fail(cycle, $sformatf(
               "%s inside a SOLVE group, expected type %0d", word_str(word), group_next));
        group_next++;
        if (kind == T_FINAL_VALUE) in_group = 0;
      end else if (kind == T_HEADER) begin
        in_group   = 1;
        group_next = T_INIT_MASK;
      end else if (kind >= T_INIT_MASK && kind <= T_FINAL_VALUE)
        fail(cycle, $sformatf("%s outside a SOLVE group", word_str(word)));
      if (kind == T_CAPTURE || kind == T_FINAL_VALUE) begin
        // The operation's last word: busy is low from the next cycle.
        if (!busy_expected) fail(cycle, "operation word with no operation running");
        busy_expected = 0;
      end
      if (item.target_limit >= 0) measure_target(item, cycle);
      if (item.measure_capture) measure_capture(item, word);
      checked_words++;
      $display("[cycle %0d] res %08h %s", cycle, word, word_str(word));
    endfunction

    function void measure_target(tb_ls_expect item, longint cycle);
      int measured;
      measured = int'(first_valid - item.target_ref);
      $display(
          "target: SOLVE header valid %0d cycles after the SOLVE word (T=%0d m=%0d n=%0d, limit T*m+2n+8 = %0d, margin %0d)",
          measured, item.target_t, item.target_m, item.target_n, item.target_limit,
          item.target_limit - measured);
      if (measured > item.target_limit)
        fail(cycle, $sformatf(
             "SOLVE header after %0d cycles, target %0d", measured, item.target_limit));
      targets_measured++;
      if (item.target_limit - measured < worst_target_margin)
        worst_target_margin = item.target_limit - measured;
    endfunction

    // Samples on the tap between the first capture cycle (CAPTURE + 2) and the capture's end
    // (word valid - 2): a CAPTURED window holds all of them, one per cycle with lin_valid high.
    function void measure_capture(tb_ls_expect item, logic [31:0] word);
      int on_tap;
      longint first_sample;
      longint last_sample;
      int status;
      int taken;
      on_tap = 0;
      first_sample = -1;
      last_sample = -1;
      for (longint c = item.capture_ref + 2; c <= first_valid - 2; c++) begin
        if (lin_history.exists(c)) begin
          on_tap++;
          if (first_sample < 0) first_sample = c;
          last_sample = c;
        end
      end
      status = int'(word[27:25]);
      taken  = int'(word[21:16]);
      if (status == 5) begin
        if (on_tap != taken)
          $fatal(1, "capture: %0d samples on the tap in the capture, %0d stored", on_tap, taken);
        $display(
            "capture: T=%0d, %0d samples stored from cycles c+%0d..c+%0d (%0d cycles), CAPTURE word valid in c+%0d",
            word[5:0], taken, first_sample - item.capture_ref, last_sample - item.capture_ref,
            last_sample - first_sample + 1, first_valid - item.capture_ref);
        captures_measured++;
      end else
        $display(
            "capture: %s after %0d samples on the tap, word valid in c+%0d",
            status_name(
                status
            ),
            on_tap,
            first_valid - item.capture_ref
        );
    endfunction

    function void report();
      if (targets_measured > 0)
        $display(
            "target: %0d SOLVE headers timed, worst margin %0d cycles",
            targets_measured,
            worst_target_margin
        );
      $display("capture: %0d complete captures measured", captures_measured);
    endfunction
  endclass

endpackage

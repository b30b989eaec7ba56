// tb_res_order_pkg: res_tx's round robin and two-entry buffer as the specification states them,
// fed from the probes of the three word streams. Every grant and every word on res is checked
// against it, so the order between sources is checked as well as the order within each.
package tb_res_order_pkg;
  import twig_seq_pkg::*;
  import tb_common_pkg::*;

  localparam int BUFFER_DEPTH = 2;

  class tb_res_order;
    int last_grant;  // the round robin starts after this source
    logic [31:0] buffer_words[$];
    int expected_sources[$];  // `order` directive: sources of the next words on res
    int unsigned grants_by_requests[8];  // grants by the set of sources requesting
    int unsigned seen_since_query[8];
    int unsigned grants;
    bit first_after_reset;
    int first_requests;

    function new();
      grants = 0;
      foreach (grants_by_requests[i]) grants_by_requests[i] = 0;
      foreach (seen_since_query[i]) seen_since_query[i] = 0;
      reset_state();
    endfunction

    function void reset_state();
      last_grant = SRC_LIN;
      buffer_words.delete();
      first_after_reset = 1;
    endfunction

    static function string mask_str(int mask);
      string text;
      text = "";
      for (int src = 0; src < NUM_SRC; src++) if (mask[src]) text = {text, src_name(src)};
      return text;
    endfunction

    function void add_order(int src);
      expected_sources.push_back(src);
    endfunction

    // Whether a grant with exactly these sources requesting happened since the last query.
    function bit contention_seen(int mask);
      bit seen;
      seen = seen_since_query[mask] != 0;
      foreach (seen_since_query[i]) seen_since_query[i] = 0;
      return seen;
    endfunction

    function void tick(pins_t pins, longint unsigned cycle);
      int requests;
      int granted;
      int predicted;
      int grant_count;
      logic [31:0] word_of[NUM_SRC];
      if (!pins.rst_n) begin
        reset_state();
        return;
      end
      // The buffer drives res from registers: the oldest word granted and not yet taken.
      if (pins.res_valid !== (buffer_words.size() > 0))
        $fatal(
            1,
            "[cycle %0d] res_tx: res_valid=%0d with %0d words granted and not taken",
            cycle,
            pins.res_valid,
            buffer_words.size()
        );
      if (pins.res_valid && pins.res_data !== buffer_words[0])
        $fatal(
            1,
            "[cycle %0d] res_tx: res_data %08h, the oldest word granted is %08h",
            cycle,
            pins.res_data,
            buffer_words[0]
        );
      requests = int'({pins.lin_word_valid, pins.walk_valid, pins.cmd_word_valid});
      word_of[SRC_CMD] = pins.cmd_word_data;
      word_of[SRC_WALK] = pins.walk_data;
      word_of[SRC_LIN] = pins.lin_word_data;
      // Room is the buffer state at the start of the cycle, never res_ready of this cycle.
      predicted = -1;
      if (buffer_words.size() < BUFFER_DEPTH)
        for (int step = 1; step <= NUM_SRC; step++) begin
          int src;
          src = (last_grant + step) % NUM_SRC;
          if (predicted < 0 && requests[src]) predicted = src;
        end
      granted = -1;
      grant_count = 0;
      if (pins.cmd_word_valid && pins.cmd_word_ready) begin
        granted = SRC_CMD;
        grant_count++;
      end
      if (pins.walk_valid && pins.walk_ready) begin
        granted = SRC_WALK;
        grant_count++;
      end
      if (pins.lin_word_valid && pins.lin_word_ready) begin
        granted = SRC_LIN;
        grant_count++;
      end
      if (grant_count > 1 || granted != predicted)
        $fatal(
            1,
            "[cycle %0d] res_tx: sources %s requesting, last grant %s, %0d words buffered: granted %s, round robin gives %s",
            cycle,
            mask_str(
                requests
            ),
            src_name(
                last_grant
            ),
            buffer_words.size(),
            grant_count == 0 ? "none" : src_name(
                granted
            ),
            predicted < 0 ? "none" : src_name(
                predicted
            )
        );
      if (pins.res_valid && pins.res_ready) begin
        if (expected_sources.size() > 0) begin
          int want;
          want = expected_sources.pop_front();
          if (word_source(pins.res_data) != want)
            $fatal(
                1,
                "[cycle %0d] res: word %08h comes from %s, the order directive expects %s",
                cycle,
                pins.res_data,
                src_name(
                    word_source(pins.res_data)
                ),
                src_name(
                    want
                )
            );
        end
        void'(buffer_words.pop_front());
      end
      if (predicted >= 0) begin
        grants++;
        grants_by_requests[requests]++;
        seen_since_query[requests]++;
        if (first_after_reset) begin
          first_after_reset = 0;
          first_requests = requests;
          $display("[cycle %0d] res_tx: first grant after reset: %s requesting, %s granted", cycle,
                   mask_str(requests), src_name(predicted));
        end
        buffer_words.push_back(word_of[predicted]);
        last_grant = predicted;
      end
    endfunction

    function void final_check();
      if (expected_sources.size() != 0)
        $fatal(1, "res: %0d words of the order directive never arrived", expected_sources.size());
    endfunction

    function void report();
      $display("res_tx: %0d grants checked against the round robin", grants);
      for (int mask = 3; mask < 8; mask++)
      if (mask != 4 && grants_by_requests[mask] != 0)
        $display(
            "res_tx: %0d grants with sources %s requesting at once",
            grants_by_requests[mask],
            mask_str(
                mask
            )
        );
    endfunction
  endclass

endpackage

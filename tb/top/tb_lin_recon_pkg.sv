// tb_lin_recon_pkg: the bench's own model of lin_chk as the specification states it (records,
// checked flag, mismatch, lin_alarm, the single LIN_MISMATCH report, the LIN_TEST injection), fed
// from the pins and compared with lin_rec_* cycle by cycle. A SET_LIN taken in cycle e commits at
// the end of the first cycle from e+1 on that holds no report and takes no first mismatch.
package tb_lin_recon_pkg;
  import twig_seq_pkg::*;
  import tb_common_pkg::*;
  import tb_scoreboard_pkg::*;

  localparam int SAMPLE_MAX = (1 << R_SAMPLE_W) - 1;

  class tb_lin_recon;
    tb_scoreboard sb;

    // Rows the case says lin_chk must use at the next commit (lin_rows), cross-checked against
    // the rows decoded from the SET_LIN_ROW words taken on cmd.
    bit case_rows_given;
    int case_k;
    logic [WIN_BITS_MAX-1:0] case_rows[L_MAX];
    logic [WIN_BITS_MAX-1:0] staged_rows[L_MAX];

    int active_k;
    logic [WIN_BITS_MAX-1:0] active_rows[L_MAX];
    bit commit_pending;
    longint unsigned commit_cycle;  // first cycle the commit request is up
    int commit_k;
    longint unsigned commit_waits;  // cycles commits waited for a report to be taken
    bit commit_done_pending;
    longint unsigned commit_done_cycle;

    // LIN_TEST: armed at the end of arm_cycle, used by the next checked record after it.
    bit arm_pending;
    longint unsigned arm_cycle;
    logic [L_MAX-1:0] arm_bits;
    bit inj_armed;
    logic [L_MAX-1:0] inj_bits;
    int unsigned injections;

    // Samples since the last commit, and the last K_MAX samples (newest last).
    int unsigned since_commit;
    logic [M_MAX-1:0] y_hist[$];
    logic [L_MAX-1:0] u_hist[$];
    longint unsigned cycle_hist[$];
    bit alarm;
    bit reported;

    // Record and alarm due in the next cycle.
    bit exp_valid;
    bit exp_checked;
    bit exp_mismatch;
    logic [L_MAX-1:0] exp_u;
    bit exp_alarm;
    longint unsigned exp_fault_cycle;
    bit exp_consecutive;
    // The order the due record was judged with: a commit can take effect between its sample and
    // its check, and the k+1 target is that of the sample's own configuration.
    int exp_k;
    bit first_mismatch_now;

    // Hand-derived words the bench's own reconstruction must produce (lin_calc).
    logic [31:0] hand_words[$];

    // Figures reported at the end.
    int unsigned records;
    int unsigned checked_records;
    int unsigned mismatches;
    int unsigned reports;
    int unsigned reports_dropped;
    int unsigned commits;
    // Per k: cycles from the faulty sample to its flagged record, with samples every cycle
    // (where the k+1 target applies) and with gaps in the window (no target).
    int worst_delay[int];
    int worst_delay_gaps[int];
    int unchecked_seen[int];  // per k: unchecked records counted after the last commit
    int flushes_seen[int];  // per k: commits whose flush was counted to its first checked record
    int unchecked_after_commit;
    bit counting_unchecked;

    function new(tb_scoreboard sb);
      this.sb = sb;
      case_rows_given = 0;
      records = 0;
      checked_records = 0;
      mismatches = 0;
      reports = 0;
      reports_dropped = 0;
      commits = 0;
      commit_waits = 0;
      injections = 0;
      reset_state();
    endfunction

    function void reset_state();
      active_k = 0;
      foreach (active_rows[i]) active_rows[i] = '0;
      foreach (staged_rows[i]) staged_rows[i] = '0;
      commit_pending = 0;
      commit_done_pending = 0;
      since_commit = 0;
      y_hist.delete();
      u_hist.delete();
      cycle_hist.delete();
      alarm = 0;
      reported = 0;
      exp_valid = 0;
      exp_checked = 0;
      exp_mismatch = 0;
      exp_u = '0;
      exp_alarm = 0;
      counting_unchecked = 0;
      arm_pending = 0;
      inj_armed = 0;
      inj_bits = '0;
    endfunction

    function void set_case_rows(int k, logic [WIN_BITS_MAX-1:0] rows[L_MAX]);
      if (k < 0 || k > cfg.k_max) $fatal(1, "lin_rows: k=%0d outside 0..%0d", k, cfg.k_max);
      case_k = k;
      case_rows = rows;
      case_rows_given = 1;
    endfunction

    function logic [WIN_BITS_MAX-1:0] used_bits(int k);
      return (WIN_BITS_MAX'(1) << (k * cfg.m)) - 1;
    endfunction

    function void commit(longint unsigned cycle);
      if (case_rows_given) begin
        if (case_k != commit_k)
          $fatal(
              1, "[cycle %0d] lin: SET_LIN k=%0d but lin_rows says k=%0d", cycle, commit_k, case_k
          );
        for (int i = 0; i < cfg.l; i++)
        if (((case_rows[i] ^ staged_rows[i]) & used_bits(commit_k)) != 0)
          $fatal(
              1,
              "[cycle %0d] lin: row %0d staged by SET_LIN_ROW is %06h, lin_rows says %06h",
              cycle,
              i,
              staged_rows[i],
              case_rows[i]
          );
        case_rows_given = 0;
      end
      active_k = commit_k;
      active_rows = staged_rows;
      since_commit = 0;
      alarm = 0;
      reported = 0;
      inj_armed = 0;
      commits++;
      unchecked_after_commit = 0;
      counting_unchecked = (commit_k > 0);
      $display("[cycle %0d] lin: commit k=%0d takes effect", cycle, commit_k);
    endfunction

    // Compares the record and alarm seen in cycle `cycle` with what is due.
    function void check_record(pins_t pins, longint unsigned cycle);
      if (pins.lin_rec_valid !== exp_valid)
        $fatal(
            1,
            "[cycle %0d] lin_rec_valid=%0d, expected %0d (one record per sample, in the next cycle)",
            cycle,
            pins.lin_rec_valid,
            exp_valid
        );
      if (exp_valid) begin
        if (pins.lin_rec_checked !== exp_checked)
          $fatal(
              1,
              "[cycle %0d] lin_rec_checked=%0d, expected %0d (k=%0d, sample %0d since commit)",
              cycle,
              pins.lin_rec_checked,
              exp_checked,
              exp_k,
              since_commit
          );
        if (pins.lin_rec_mismatch !== exp_mismatch)
          $fatal(
              1,
              "[cycle %0d] lin_rec_mismatch=%0d, expected %0d (reconstructed u=%b)",
              cycle,
              pins.lin_rec_mismatch,
              exp_mismatch,
              exp_u
          );
        if (exp_checked && pins.lin_rec_u !== exp_u)
          $fatal(1, "[cycle %0d] lin_rec_u=%b, expected %b", cycle, pins.lin_rec_u, exp_u);
        if (exp_mismatch) begin
          int delay;
          delay = int'(cycle - exp_fault_cycle);
          // The k+1 target holds for samples every cycle.
          if (exp_consecutive && delay > exp_k + 1)
            $fatal(
                1,
                "[cycle %0d] lin: mismatch flagged %0d cycles after its sample, k+1=%0d",
                cycle,
                delay,
                exp_k + 1
            );
          if (exp_consecutive) begin
            if (!worst_delay.exists(exp_k) || delay > worst_delay[exp_k])
              worst_delay[exp_k] = delay;
          end else if (!worst_delay_gaps.exists(exp_k) || delay > worst_delay_gaps[exp_k]) begin
            worst_delay_gaps[exp_k] = delay;
          end
        end
      end
      if (pins.lin_alarm !== exp_alarm)
        $fatal(1, "[cycle %0d] lin_alarm=%0d, expected %0d", cycle, pins.lin_alarm, exp_alarm);
    endfunction

    function void take_sample(pins_t pins, longint unsigned cycle);
      logic [L_MAX-1:0] rec;
      logic [L_MAX-1:0] applied;
      int base;
      bit checked;
      bit injected;
      injected = 0;
      y_hist.push_back(pins.lin_y);
      u_hist.push_back(pins.lin_u);
      cycle_hist.push_back(cycle);
      if (y_hist.size() > cfg.k_max) begin
        void'(y_hist.pop_front());
        void'(u_hist.pop_front());
        void'(cycle_hist.pop_front());
      end
      if (since_commit < 32'hFFFF_FFFF) since_commit++;
      checked = (active_k >= 1) && (since_commit >= active_k);
      rec = '0;
      applied = '0;
      if (checked) begin
        // Window position d holds the sample k-1-d samples back; position 0 is the oldest.
        base = y_hist.size() - active_k;
        for (int i = 0; i < cfg.l; i++)
        for (int d = 0; d < active_k; d++)
        for (int j = 0; j < cfg.m; j++) if (active_rows[i][d*cfg.m+j]) rec[i] ^= y_hist[base+d][j];
        applied = u_hist[base];
        if (inj_armed) begin
          // The self-test inverts the given bits of this checked record's reconstruction.
          rec ^= inj_bits;
          injected  = 1;
          inj_armed = 0;
          injections++;
          $display("[cycle %0d] lin: injection of bits %b applied to this record", cycle, inj_bits);
        end
        exp_fault_cycle = cycle_hist[base];
        exp_consecutive = (cycle - cycle_hist[base]) == longint'(active_k - 1);
        exp_k = active_k;
        checked_records++;
      end
      records++;
      if (counting_unchecked) begin
        if (checked) begin
          if (unchecked_after_commit != active_k - 1)
            $fatal(
                1,
                "[cycle %0d] lin: bench counted %0d unchecked records after the commit",
                cycle,
                unchecked_after_commit
            );
          counting_unchecked = 0;
          unchecked_seen[active_k] = unchecked_after_commit;
          if (!flushes_seen.exists(active_k)) flushes_seen[active_k] = 0;
          flushes_seen[active_k]++;
        end else unchecked_after_commit++;
      end
      if (!checked) exp_k = active_k;
      exp_valid = 1;
      exp_checked = checked;
      exp_mismatch = checked && (rec != applied);
      exp_u = rec;
      if (exp_mismatch) begin
        mismatches++;
        if (!reported) begin
          int unsigned index;
          logic [31:0] word;
          reported = 1;
          alarm = 1;
          first_mismatch_now = 1;
          index = since_commit - active_k;
          if (index > SAMPLE_MAX) index = SAMPLE_MAX;
          word = make_lin_verdict(injected, R_SAMPLE_W'(index), R_BITS_W'(applied ^ rec));
          if (hand_words.size() > 0) begin
            if (hand_words[0] !== word)
              $fatal(
                  1,
                  "[cycle %0d] lin: bench reconstruction gives %08h, lin_calc says %08h",
                  cycle,
                  word,
                  hand_words[0]
              );
            void'(hand_words.pop_front());
          end
          // A commit waits until lin_chk's report is taken, so the first mismatch of a
          // configuration never finds the previous one's report still held.
          if (pins.lin_word_valid && !pins.lin_word_ready)
            $fatal(
                1,
                "[cycle %0d] lin: first mismatch %08h while a LIN_MISMATCH report of an earlier configuration is held",
                cycle,
                word
            );
          reports++;
          sb.add(SRC_LIN, word);
        end
      end
    endfunction

    // Decodes the lin_chk commands among the words taken on cmd (fields per the command table;
    // a word failing its range check is dropped by cmd_rx and changes nothing).
    function void cmd_taken(logic [31:0] word, longint unsigned cycle);
      int row;
      int k;
      case (word[31:28])
        OPC_SET_LIN_ROW: begin
          row = int'(word[26:24]);
          if (row < cfg.l && (word[23:0] >> cfg.win_bits) == 0)
            staged_rows[row] = word[WIN_BITS_MAX-1:0];
        end
        OPC_SET_LIN: begin
          k = int'(word[3:0]);
          if (k <= cfg.k_max) begin
            // The strobe reaches lin_chk in the cycle after the word is taken and commits at
            // the end of that cycle (specification, "Command flow").
            commit_pending = 1;
            commit_cycle = cycle + 1;
            commit_k = k;
          end
        end
        OPC_EXT: begin
          // LIN_TEST: refused for bits 0 or beyond L (RANGE) and while disarmed (NOT_ARMED).
          if (word[F_SUB_LSB+:F_SUB_W] == SUB_LIN_TEST && word[7:0] != 0 && (word[7:0] >> cfg.l) == 0 &&
              active_k != 0) begin
            arm_pending = 1;
            arm_cycle = cycle + 1;
            arm_bits = word[L_MAX-1:0];
          end
        end
        default: ;
      endcase
    endfunction

    // One cycle of the pins, in order: check what is visible now, take this cycle's sample
    // with the configuration in force, apply a commit whose strobe is in this cycle, decode
    // this cycle's command word.
    function void tick(pins_t pins, longint unsigned cycle);
      if (!pins.rst_n) begin
        reset_state();
        return;
      end
      check_record(pins, cycle);
      exp_valid = 0;
      first_mismatch_now = 0;
      if (pins.lin_valid) take_sample(pins, cycle);
      // SET_LIN holds the command stream until its commit: cmd_ready low while the request
      // waits, high again in the cycle after the commit.
      if (commit_pending && cycle >= commit_cycle && pins.cmd_ready)
        $fatal(1, "[cycle %0d] lin: cmd_ready high while the SET_LIN commit still waits", cycle);
      if (commit_done_pending && cycle == commit_done_cycle + 1) begin
        commit_done_pending = 0;
        if (!pins.cmd_ready)
          $fatal(1, "[cycle %0d] lin: cmd_ready still low in the cycle after the commit", cycle);
      end
      if (commit_pending && cycle >= commit_cycle) begin
        // The request waits while lin_chk holds a report or takes a first mismatch now: that
        // mismatch belongs to the old configuration and its report must be taken first.
        if (pins.lin_word_valid || first_mismatch_now) commit_waits++;
        else begin
          commit_pending = 0;
          commit_done_pending = 1;
          commit_done_cycle = cycle;
          commit(cycle);
        end
      end
      if (arm_pending && arm_cycle == cycle) begin
        arm_pending = 0;
        inj_armed = 1;
        inj_bits = arm_bits;
      end
      exp_alarm = alarm;
      if (pins.cmd_valid && pins.cmd_ready) cmd_taken(pins.cmd_data, cycle);
    endfunction

    function bit idle();
      return !commit_pending && !arm_pending;
    endfunction

    function void report();
      $display(
          "lin: %0d records, %0d checked, %0d mismatches, %0d reports, %0d commits (%0d cycles waited for a report), %0d injections",
          records, checked_records, mismatches, reports, commits, commit_waits, injections);
      foreach (flushes_seen[k])
      $display(
          "lin: k=%0d unchecked records after a commit: %0d over %0d commits (expected k-1 = %0d)",
          k,
          unchecked_seen[k],
          flushes_seen[k],
          k - 1
      );
      foreach (worst_delay[k])
      $display(
          "lin: k=%0d worst mismatch flagged %0d cycles after its sample, samples every cycle (target k+1 = %0d)",
          k,
          worst_delay[k],
          k + 1
      );
      foreach (worst_delay_gaps[k])
      $display(
          "lin: k=%0d worst mismatch flagged %0d cycles after its sample with gaps in the window (no target)",
          k,
          worst_delay_gaps[k]
      );
    endfunction
  endclass

endpackage

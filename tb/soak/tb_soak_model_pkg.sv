// tb_soak_model_pkg: the soak bench's reference, twig_seq at the level of commands, experiments
// and result words as the specification states them. It decides from the pins only: the command
// words taken, x and y transfers, busy, and lin_chk's state from the bench's lin_chk model.
package tb_soak_model_pkg;
  import twig_seq_pkg::*;
  import tb_common_pkg::pins_t;
  import tb_common_pkg::SRC_CMD;
  import tb_common_pkg::SRC_WALK;
  import tb_scoreboard_pkg::*;
  import tb_lin_recon_pkg::*;

  // The soak runs the design at its default parameters.
  localparam int X_W = 2;
  localparam int Y_W = 2;
  localparam int NODES = 32;
  localparam int W_W = 4;
  localparam int M = 4;
  localparam int L = 2;
  localparam int K_MAX = 4;
  localparam int TIMEOUT_CYC = 256;
  localparam int LABEL_W = 5;
  localparam int RUN_W = 8;
  localparam int VAL_W = 5;
  localparam int SUM_W = 9;
  localparam int NUM_RESP = 1 << Y_W;
  localparam int NUM_SYM = 1 << X_W;
  localparam int NUM_BANKS = 2;
  localparam int BUDGET_RESET = (1 << SUM_W) - 1;
  localparam int STRAY_MAX = 127;
  localparam int LINCNT_MAX = 63;

  // Where the walker of the current experiment is, as the pins show it.
  typedef enum {
    E_NONE,      // no experiment in progress
    E_EXPECT_X,  // a node entered: its x becomes valid
    E_WAIT_X,    // x valid, not taken
    E_WAIT_Y     // x taken, waiting for the response
  } exp_state_e;

  class tb_soak_model;
    tb_scoreboard sb;
    tb_lin_recon recon;

    // Both banks as stored, upsets included. A branch slot's bits are not reset: they are known
    // once written, whatever resets and CLEARs came after.
    bit node_used[NUM_BANKS][NODES];
    bit node_sync[NUM_BANKS][NODES];
    bit [X_W-1:0] node_sym[NUM_BANKS][NODES];
    bit node_hdr_par[NUM_BANKS][NODES];
    bit [1:0] branch_kind[NUM_BANKS][NODES][NUM_RESP];
    bit [VAL_W-1:0] branch_value[NUM_BANKS][NODES][NUM_RESP];
    bit branch_par[NUM_BANKS][NODES][NUM_RESP];
    bit branch_known[NUM_BANKS][NODES][NUM_RESP];
    bit [W_W-1:0] sym_weight[NUM_BANKS][NUM_SYM];
    bit sym_weight_par[NUM_BANKS][NUM_SYM];
    bit [NUM_RESP-1:0] yalpha[NUM_BANKS];
    bit yalpha_par[NUM_BANKS];
    bit validated[NUM_BANKS];
    int active;
    int budget;
    bit fail;
    bit bank_error;
    bit fail_late;  // set by a CHECK-cycle verdict, at the end of this cycle's model step
    bit bank_error_late;
    int stray;

    // The RUN and its experiment.
    bit run_active;  // the RUN has an experiment in progress or still to decide
    bit run_quiet;
    int repeats_left;  // experiments of the RUN not yet started
    int completed;
    int non_ok;
    logic [2:0] first_status;
    int first_leaf;
    bit swap_pending;
    bit boundary_pending;
    longint unsigned run_cycle;  // cycle the last accepted RUN word was taken
    bit run_seen;
    exp_state_e exp_state;
    int exp_bank;
    int exp_budget;
    int exp_node;
    int exp_sum;
    int exp_steps;
    int step_t;  // the specification's timeout counter t of the current step
    bit first_x_due;  // the RUN's first experiment entered its root: x valid two cycles after
    int last_pass_weight;  // heaviest path of the last VALIDATE pass
    // The walker's checked copies of the weights and the alphabet, taken at experiment start.
    bit [W_W-1:0] exp_w[NUM_SYM];
    bit [NUM_RESP-1:0] exp_ya;
    bit exp_copy_bad;
    // The periodic check (period_tmr). Period starts are at arm + k periods; the stimulus keeps
    // every period's RUN shorter than the period, so no start is an overrun.
    int period_reg;
    bit per_active;
    bit per_run;  // the RUN in progress is a period's
    bit per_aborted;  // ABORT during the period's RUN: it is the check's last
    bit per_stop;
    int per_count;
    longint unsigned per_next;  // cycle of the next period start
    int per_done;
    int per_failed;
    int unsigned per_checks;
    int unsigned per_runs_done;
    int unsigned per_runs_failed;
    int unsigned per_zero_summaries;
    int unsigned ext_reads;

    // lin_chk mismatch records since the last commit (STATUS lincnt).
    int lin_mismatches;
    int unsigned last_commits;

    // What the soak covered.
    int unsigned errors_by_reason[16];
    int unsigned verdicts_by_status[8];
    int unsigned validates_by_reason[16];
    int unsigned validate_passes;
    int unsigned rechecks;
    int unsigned reads_by_item[8];
    int unsigned statuses_idle;
    int unsigned statuses_running;
    int unsigned runs;
    int unsigned quiet_runs;
    int unsigned experiments;
    int unsigned aborts_in_run;
    int unsigned swaps_now;
    int unsigned swaps_at_boundary;
    int unsigned cancels_by_flag;
    int unsigned upsets;
    int unsigned resets;
    int unsigned strays_seen;
    int unsigned unused_children;  // NO_MATCH at a child a double flip left unused
    int unsigned commands;

    function new(tb_scoreboard sb, tb_lin_recon recon);
      this.sb = sb;
      this.recon = recon;
      foreach (branch_known[b, n, r]) branch_known[b][n][r] = 0;
      foreach (errors_by_reason[i]) errors_by_reason[i] = 0;
      foreach (verdicts_by_status[i]) verdicts_by_status[i] = 0;
      foreach (validates_by_reason[i]) validates_by_reason[i] = 0;
      foreach (reads_by_item[i]) reads_by_item[i] = 0;
      validate_passes = 0;
      rechecks = 0;
      statuses_idle = 0;
      statuses_running = 0;
      runs = 0;
      quiet_runs = 0;
      experiments = 0;
      aborts_in_run = 0;
      swaps_now = 0;
      swaps_at_boundary = 0;
      cancels_by_flag = 0;
      upsets = 0;
      resets = 0;
      strays_seen = 0;
      unused_children = 0;
      commands = 0;
      last_commits = 0;
      reset_state();
    endfunction

    // Reset: bank A active, both banks cleared as by CLEAR, budget 2^SUM_W-1, walker idle, stray
    // count, fail and the bank-error bit cleared.
    function void reset_state();
      for (int b = 0; b < NUM_BANKS; b++) clear_bank(b);
      active = BANK_A;
      budget = BUDGET_RESET;
      fail = 0;
      bank_error = 0;
      fail_late = 0;
      bank_error_late = 0;
      stray = 0;
      run_active = 0;
      run_quiet = 0;
      repeats_left = 0;
      swap_pending = 0;
      boundary_pending = 0;
      exp_state = E_NONE;
      lin_mismatches = 0;
      run_seen = 0;
      first_x_due = 0;
      last_pass_weight = 0;
      period_reg = PERIOD_RESET;
      per_active = 0;
      per_run = 0;
      per_aborted = 0;
      per_done = 0;
      per_failed = 0;
    endfunction

    function void clear_bank(int b);
      for (int n = 0; n < NODES; n++) begin
        node_used[b][n] = 0;
        node_sync[b][n] = 0;
        node_sym[b][n] = '0;
        node_hdr_par[b][n] = 0;
      end
      for (int s = 0; s < NUM_SYM; s++) begin
        sym_weight[b][s] = '0;
        sym_weight_par[b][s] = 0;
      end
      yalpha[b] = '0;
      yalpha_par[b] = 0;
      validated[b] = 0;
    endfunction

    // ------------------------------------------------------------ parity of stored items
    function bit hdr_bad(int b, int n);
      return node_used[b][n] ^ node_sync[b][n] ^ (^node_sym[b][n]) ^ node_hdr_par[b][n];
    endfunction

    function bit branch_bad(int b, int n, int r);
      return (^branch_kind[b][n][r]) ^ (^branch_value[b][n][r]) ^ branch_par[b][n][r];
    endfunction

    function bit weight_bad(int b, int s);
      return (^sym_weight[b][s]) ^ sym_weight_par[b][s];
    endfunction

    function bit yalpha_bad(int b);
      return (^yalpha[b]) ^ yalpha_par[b];
    endfunction

    // A used node's slots are read by the walker and VALIDATE: the stimulus never lets a node
    // with a slot never written become used.
    function void slots_known(int b, int n);
      for (int r = 0; r < NUM_RESP; r++)
      if (!branch_known[b][n][r])
        $fatal(
            1, "soak: stimulus made node %0d of bank %0d used with slot %0d never written", n, b, r
        );
    endfunction

    // The walker's check in the first cycle of an entered node: header and every branch slot;
    // the checked copies of the weights and the alphabet (all of them, from experiment start).
    function bit entry_bad(int b, int n);
      bit bad;
      if (!hdr_bad(b, n)) slots_known(b, n);
      bad = hdr_bad(b, n) || exp_copy_bad;
      for (int r = 0; r < NUM_RESP; r++) bad |= branch_bad(b, n, r);
      return bad;
    endfunction

    function int weight_of(int b, int n);
      return int'(sym_weight[b][node_sym[b][n]]);
    endfunction

    // The weight of a node's symbol as the walker has it during an experiment: its copy.
    function int copy_weight_of(int b, int n);
      return int'(exp_w[node_sym[b][n]]);
    endfunction

    // ------------------------------------------------------------ storage upsets
    // One stored bit flipped by the bench's deposit (tb_common_pkg's upset arrays).
    function void upset(tb_common_pkg::upset_t up);
      int b;
      int i;
      int j;
      int k;
      b = up.bank;
      i = up.index;
      j = up.slot;
      k = up.bit_index;
      upsets++;
      case (up.array)
        tb_common_pkg::UP_NODE_USED: node_used[b][i] ^= 1'b1;
        tb_common_pkg::UP_NODE_SYNC: node_sync[b][i] ^= 1'b1;
        tb_common_pkg::UP_NODE_SYM: node_sym[b][i][k] ^= 1'b1;
        tb_common_pkg::UP_NODE_HDR_PAR: node_hdr_par[b][i] ^= 1'b1;
        tb_common_pkg::UP_BRANCH_KIND: branch_kind[b][i][j][k] ^= 1'b1;
        tb_common_pkg::UP_BRANCH_VALUE: branch_value[b][i][j][k] ^= 1'b1;
        tb_common_pkg::UP_BRANCH_PAR: branch_par[b][i][j] ^= 1'b1;
        tb_common_pkg::UP_SYM_WEIGHT: sym_weight[b][i][k] ^= 1'b1;
        tb_common_pkg::UP_SYM_WEIGHT_PAR: sym_weight_par[b][i] ^= 1'b1;
        tb_common_pkg::UP_YALPHA: yalpha[b][k] ^= 1'b1;
        default: yalpha_par[b] ^= 1'b1;
      endcase
    endfunction

    // ------------------------------------------------------------ result words
    function void expect_cmd(logic [31:0] word);
      sb.add(SRC_CMD, word);
    endfunction

    function void error(logic [3:0] reason, logic [31:0] word);
      logic [3:0] opcode;
      opcode = word[31:28];
      errors_by_reason[reason]++;
      expect_cmd(make_error(reason, opcode, opcode == OPC_EXT ? word[27:24] : 4'h0));
    endfunction

    // ------------------------------------------------------------ the walker
    // A verdict. One reached through a CHECK cycle (`checked`) is made at the end of the cycle
    // after the one that decided it, so its fail and bank-error bits are set after this cycle's
    // command (a CLEAR_FAIL taken now strobes at that very edge, and fail stays high).
    function void verdict(logic [2:0] status, int leaf, bit checked = 0);
      logic [31:0] word;
      word = make_verdict(status, R_LEAF_W'(leaf), R_SUM_W'(exp_sum), R_STEPS_W'(exp_steps));
      verdicts_by_status[status]++;
      experiments++;
      completed++;
      if (status != ST_OK) begin
        if (checked) fail_late = 1;
        else fail = 1;
        if (non_ok == 0) begin
          first_status = status;
          first_leaf   = leaf;
        end
        non_ok++;
      end
      if (status == ST_BANK_ERROR) begin
        validated[exp_bank] = 0;
        if (checked) bank_error_late = 1;
        else bank_error = 1;
      end
      if (!run_quiet || status != ST_OK) sb.add(SRC_WALK, word);
      exp_state = E_NONE;
      boundary_pending = 1;
    endfunction

    // A node decided on: entered, or ended at without entering it after one CHECK cycle on its
    // header (and, for BUDGET, the weight compared).
    function void decide(int node, int from);
      int b;
      b = exp_bank;
      if (!node_used[b][node]) begin
        if (hdr_bad(b, node) || exp_copy_bad) verdict(ST_BANK_ERROR, node, 1);
        else begin
          if (node != 0) unused_children++;
          verdict(ST_NO_MATCH, from, 1);
        end
      end else if (exp_sum + copy_weight_of(b, node) > exp_budget) begin
        if (hdr_bad(b, node) || exp_copy_bad) verdict(ST_BANK_ERROR, node, 1);
        else verdict(ST_BUDGET, node, 1);
      end else begin
        exp_node  = node;
        exp_state = E_EXPECT_X;
      end
    endfunction

    function void start_experiment();
      exp_bank = active;
      exp_budget = budget;
      exp_sum = 0;
      exp_steps = 0;
      exp_copy_bad = yalpha_bad(exp_bank);
      for (int s = 0; s < NUM_SYM; s++) begin
        exp_w[s] = sym_weight[exp_bank][s];
        exp_copy_bad |= weight_bad(exp_bank, s);
      end
      exp_ya = yalpha[exp_bank];
      decide(0, 0);
    endfunction

    function void take_response(int y);
      int b;
      int slot;
      int child;
      b = exp_bank;
      if (!exp_ya[y]) begin
        verdict(ST_ILLEGAL_Y, exp_node);
        return;
      end
      slot = node_sync[b][exp_node] ? 0 : y;
      case (branch_kind[b][exp_node][slot])
        KIND_LEAF: verdict(ST_OK, int'(branch_value[b][exp_node][slot]));
        KIND_CHILD: begin
          child = int'(branch_value[b][exp_node][slot]);
          // The walker does not rely on VALIDATE: a child not above its parent ends the
          // experiment at the parent.
          if (child >= NODES || child <= exp_node) verdict(ST_NO_MATCH, exp_node);
          else decide(child, exp_node);
        end
        default:   verdict(ST_NO_MATCH, exp_node);
      endcase
    endfunction

    function void x_taken();
      exp_steps++;
      exp_sum += copy_weight_of(exp_bank, exp_node);
    endfunction

    // One cycle of the x and y streams. t = 1 in the first cycle x is valid for a step; the
    // response is in time if accepted in a cycle with t <= TIMEOUT_CYC, from the cycle after x
    // was taken; any other response is stray.
    function void walker_cycle(pins_t pins, longint unsigned cycle);
      bit y_taken;
      bit waited;
      y_taken = pins.y_valid && pins.y_ready;
      waited  = 0;
      case (exp_state)
        E_NONE: begin
          if (pins.x_valid) $fatal(1, "[cycle %0d] soak: x_valid with no experiment due", cycle);
        end
        E_EXPECT_X: begin
          if (first_x_due && (pins.x_valid !== (cycle == run_cycle + 2) || cycle > run_cycle + 2))
            $fatal(
                1,
                "[cycle %0d] soak: first x of the RUN taken in cycle %0d not valid two cycles after it",
                cycle,
                run_cycle
            );
          if (pins.x_valid) begin
            first_x_due = 0;
            step_t = 1;
            if (pins.x_data !== tb_common_pkg::X_W_MAX'(node_sym[exp_bank][exp_node]))
              $fatal(
                  1,
                  "[cycle %0d] soak: x_data=%0d at node %0d of bank %0d, stored symbol %0d",
                  cycle,
                  pins.x_data,
                  exp_node,
                  exp_bank,
                  node_sym[exp_bank][exp_node]
              );
            if (entry_bad(exp_bank, exp_node)) begin
              // Found at the end of the node's first cycle: x counts only if taken in it.
              if (pins.x_ready) x_taken();
              verdict(ST_BANK_ERROR, exp_node);
            end else if (pins.x_ready) begin
              x_taken();
              exp_state = E_WAIT_Y;
            end else exp_state = E_WAIT_X;
          end
        end
        E_WAIT_X: begin
          step_t++;
          if (!pins.x_valid)
            $fatal(1, "[cycle %0d] soak: x_valid withdrawn at t=%0d", cycle, step_t);
          if (pins.x_data !== tb_common_pkg::X_W_MAX'(node_sym[exp_bank][exp_node]))
            $fatal(1, "[cycle %0d] soak: x_data changed while waiting for x_ready", cycle);
          if (pins.x_ready) begin
            x_taken();
            exp_state = E_WAIT_Y;
          end
          if (step_t >= TIMEOUT_CYC) verdict(ST_TIMEOUT, exp_node);
        end
        default: begin  // E_WAIT_Y
          step_t++;
          if (pins.x_valid)
            $fatal(1, "[cycle %0d] soak: x_valid while the response is awaited", cycle);
          if (y_taken) begin
            waited = 1;
            take_response(int'(pins.y_data));
          end else if (step_t >= TIMEOUT_CYC) verdict(ST_TIMEOUT, exp_node);
        end
      endcase
      if (y_taken && !waited) begin
        strays_seen++;
        if (stray < STRAY_MAX) stray++;
      end
    endfunction

    // At an experiment boundary a pending swap is taken before the next repeat starts. A RUN
    // whose bank lost its validated flag (BANK_ERROR, a failed re-check) starts no further
    // experiment, also when a swap to a validated bank is taken at that boundary; otherwise the
    // RUN ends when no repeat is left (SUMMARY for a quiet RUN).
    function void resolve_boundary();
      bit bank_ok;
      while (boundary_pending) begin
        boundary_pending = 0;
        bank_ok = validated[active];
        if (swap_pending) begin
          active = 1 - active;
          swap_pending = 0;
          swaps_at_boundary++;
        end
        if (repeats_left > 0 && bank_ok && validated[active]) begin
          repeats_left--;
          start_experiment();
        end else begin
          bit cut;
          cut = repeats_left > 0;
          if (repeats_left > 0) cancels_by_flag++;
          repeats_left = 0;
          run_active   = 0;
          if (per_run) begin
            // A period's RUN speaks only when it failed or is the check's last.
            if (non_ok > 0 || cut || per_aborted || !per_active)
              sb.add(SRC_WALK, make_summary(
                     R_COUNT_W'(completed), R_COUNT_W'(non_ok), first_status, R_LEAF_W'(first_leaf)
                     ));
            per_done++;
            per_runs_done++;
            if (non_ok > 0) begin
              per_failed++;
              per_runs_failed++;
            end
            if (cut || (non_ok > 0 && per_stop)) per_active = 0;
            per_run = 0;
            per_aborted = 0;
          end else if (run_quiet)
            sb.add(SRC_WALK, make_summary(
                   R_COUNT_W'(completed), R_COUNT_W'(non_ok), first_status, R_LEAF_W'(first_leaf)));
        end
      end
    endfunction

    // Whether a command whose effect depends on the experiment boundary (SWAP, ABORT,
    // SET_BUDGET, CLEAR_FAIL during a RUN) may be taken in the coming cycle c. Its strobe acts
    // at the end of c+1; an experiment that ends in cycle r (response accepted, t reaching
    // TIMEOUT_CYC, a parity error in a node's first cycle) has its verdict taken in r+1 at the
    // earliest and the next repeat starts a cycle after that, so any r >= c leaves the next
    // start after the strobe. That holds while the current experiment's x has been seen and it
    // has not ended (WAIT_X, WAIT_Y), or while a RUN's first experiment has entered its root and
    // its x is due (the cycles after the RUN word), or with no RUN at all. Not when an
    // experiment ends at its root without x: the pins do not show when that happens.
    function bit boundary_safe(bit busy_now, longint unsigned cycle_now);
      return exp_state == E_WAIT_X || exp_state == E_WAIT_Y ||
          (exp_state == E_EXPECT_X && first_x_due) || idle_now(busy_now, cycle_now);
    endfunction

    // No RUN in progress in the coming cycle: busy low, and not the cycle after an accepted RUN
    // (its experiment has started, its busy is not up yet, and one that ends at its root shows
    // nothing on the pins).
    function bit idle_now(bit busy_now, longint unsigned cycle_now);
      return !run_active && !busy_now && !(run_seen && cycle_now == run_cycle + 1);
    endfunction

    // ------------------------------------------------------------ validator
    function logic [31:0] validate(int b, bit recheck);
      int height[NODES];
      int below;
      bit pass;
      logic [3:0] reason;
      int node;
      int weight;
      pass   = 1;
      reason = VF_NONE;
      node   = 0;
      weight = 0;
      for (int s = 0; s < NUM_SYM; s++) if (weight_bad(b, s)) pass = 0;
      if (yalpha_bad(b)) pass = 0;
      if (!pass) reason = VF_TABLE_PARITY;
      for (int n = NODES - 1; n >= 0 && pass; n--) begin
        height[n] = 0;
        if (hdr_bad(b, n)) begin
          pass   = 0;
          reason = VF_PARITY;
          node   = n;
        end else if (node_used[b][n]) begin
          slots_known(b, n);
          for (int r = 0; r < NUM_RESP; r++)
          if (pass && branch_bad(b, n, r)) begin
            pass   = 0;
            reason = VF_PARITY;
            node   = n;
          end
          if (pass && sym_weight[b][node_sym[b][n]] == 0) begin
            pass   = 0;
            reason = VF_BAD_SYMBOL;
            node   = n;
          end
          below = 0;
          for (int r = 0; r < (node_sync[b][n] ? 1 : NUM_RESP); r++)
          if (pass && branch_kind[b][n][r] == KIND_CHILD) begin
            int child;
            child = int'(branch_value[b][n][r]);
            if (child >= NODES || child <= n || !node_used[b][child]) begin
              pass   = 0;
              reason = VF_BAD_CHILD;
              node   = n;
            end else if (height[child] > below) below = height[child];
          end
          height[n] = weight_of(b, n) + below;
        end
      end
      if (pass && !node_used[b][0]) begin
        pass   = 0;
        reason = VF_NO_ROOT;
      end
      if (pass && height[0] > budget) begin
        pass   = 0;
        reason = VF_OVER_BUDGET;
        weight = height[0];
      end
      if (pass) begin
        weight = height[0];
        last_pass_weight = weight;
      end
      if (!pass) begin
        validated[b] = 0;
        if (reason == VF_PARITY || reason == VF_TABLE_PARITY) bank_error = 1;
        validates_by_reason[reason]++;
      end else begin
        // A pass sets the flag of the shadow bank only; a re-check can only clear it.
        if (b != active) validated[b] = 1;
        validate_passes++;
      end
      return make_validate(pass, 1'(b), recheck, reason, R_NODE_W'(node), R_SUM_W'(weight));
    endfunction

    // ------------------------------------------------------------ reports
    function logic [31:0] status_word(bit running);
      status_word_t word;
      int lincnt;
      lincnt = lin_mismatches > 0 ? lin_mismatches - 1 : 0;
      if (lincnt > LINCNT_MAX) lincnt = LINCNT_MAX;
      word.rtype = RTYPE_STATUS;
      word.active_bank = 1'(active);
      word.validated_a = validated[BANK_A];
      word.validated_b = validated[BANK_B];
      word.walker_state = running ? WS_RUNNING : WS_IDLE;
      word.repeats_left = R_REPEATS_W'(running ? repeats_left : 0);
      word.lin_armed = recon.active_k > 0;
      word.lin_alarm = recon.alarm;
      word.fail = fail;
      word.bank_error = bank_error;
      word.lin_mismatch_count = R_LINCNT_W'(lincnt);
      word.stray_count = R_STRAY_W'(stray);
      return word;
    endfunction

    function logic [31:0] read_word(logic [31:0] cmd);
      int b;
      int n;
      int r;
      int s;
      int row;
      logic [2:0] item;
      logic [F_INJ_W-1:0] inj;
      bit armed;
      b = int'(cmd[BANK_BIT]);
      n = int'(cmd[F_NODE_LSB+:F_NODE_W]);
      r = int'(cmd[F_RESP_LSB+:F_RESP_W]);
      s = int'(cmd[F_SYM_LSB+:F_SYM_W]);
      row = int'(cmd[F_ROW_LSB+:F_ROW_W]);
      item = cmd[F_ITEM_LSB+:F_ITEM_W];
      reads_by_item[item]++;
      case (item)
        RD_LIN_K: begin
          // A LIN_TEST taken just before arms at the end of the next cycle: READ shows it.
          armed = recon.arm_pending || recon.inj_armed;
          inj   = armed ? F_INJ_W'(recon.arm_pending ? recon.arm_bits : recon.inj_bits) : '0;
          return make_read_lin_k(inj, armed, F_K_W'(recon.active_k));
        end
        RD_NODE:
        return make_read_node(
            1'(b),
            hdr_bad(
                b, n
            ),
            R_NODE_W'(n),
            node_used[b][n],
            node_sync[b][n],
            F_SYM_W'(node_sym[b][n])
        );
        RD_BRANCH: begin
          if (!branch_known[b][n][r])
            $fatal(1, "soak: READ of branch %0d of node %0d bank %0d never written", r, n, b);
          return make_read_branch(
              1'(b),
              branch_bad(
                  b, n, r
              ),
              R_NODE_W'(n),
              F_RESP_W'(r),
              branch_kind[b][n][r],
              F_VALUE_W'(branch_value[b][n][r])
          );
        end
        RD_WEIGHT:
        return make_read_weight(
            1'(b), weight_bad(b, s), F_SYM_W'(s), F_WEIGHT_W'(sym_weight[b][s])
        );
        RD_YALPHA: return make_read_yalpha(1'(b), yalpha_bad(b), F_YALPHA_W'(yalpha[b]));
        RD_BUDGET: return make_read_budget(F_BUDGET_W'(budget));
        RD_ROW_STAGED: return make_read_row(0, F_ROW_W'(row), F_MASK_W'(recon.staged_rows[row]));
        default:
        return make_read_row(
            1, F_ROW_W'(row), F_MASK_W'(recon.active_rows[row] & recon.used_bits(recon.active_k))
        );
      endcase
    endfunction

    // ------------------------------------------------------------ commands
    // The range checks of the command table, for the fields the command uses.
    static function bit range_ok(logic [31:0] word);
      logic [3:0] opcode;
      logic [7:0] value;
      logic [1:0] kind;
      opcode = word[31:28];
      value  = word[F_VALUE_LSB+:F_VALUE_W];
      kind   = word[F_KIND_LSB+:F_KIND_W];
      case (opcode)
        OPC_SET_WEIGHT:
        return word[F_SYM_LSB+:F_SYM_W] < NUM_SYM && word[F_WEIGHT_LSB+:F_WEIGHT_W] < (1 << W_W);
        OPC_SET_YALPHA: return (word[F_YALPHA_LSB+:F_YALPHA_W] >> NUM_RESP) == 0;
        OPC_WR_NODE:
        return word[F_NODE_LSB+:F_NODE_W] < NODES && word[F_SYM_LSB+:F_SYM_W] < NUM_SYM;
        OPC_WR_BRANCH:
        return word[F_NODE_LSB+:F_NODE_W] < NODES && word[F_RESP_LSB+:F_RESP_W] < NUM_RESP &&
            kind != 2'd3 && !(kind == KIND_CHILD && value >= NODES) &&
            !(kind == KIND_LEAF && value >= (1 << LABEL_W));
        OPC_SET_BUDGET: return word[F_BUDGET_LSB+:F_BUDGET_W] < (1 << SUM_W);
        OPC_SET_LIN_ROW:
        return word[F_ROW_LSB+:F_ROW_W] < L && (word[F_MASK_LSB+:F_MASK_W] >> (M * K_MAX)) == 0;
        OPC_SET_LIN: return word[F_K_LSB+:F_K_W] <= K_MAX;
        OPC_RUN: return word[F_COUNT_LSB+:F_COUNT_W] != 0;
        OPC_READ:
        case (word[F_ITEM_LSB+:F_ITEM_W])
          RD_NODE: return word[F_NODE_LSB+:F_NODE_W] < NODES;
          RD_BRANCH:
          return word[F_NODE_LSB+:F_NODE_W] < NODES && word[F_RESP_LSB+:F_RESP_W] < NUM_RESP;
          RD_WEIGHT: return word[F_SYM_LSB+:F_SYM_W] < NUM_SYM;
          RD_ROW_STAGED, RD_ROW_ACTIVE: return word[F_ROW_LSB+:F_ROW_W] < L;
          default: return 1;
        endcase
        OPC_EXT:
        case (word[F_SUB_LSB+:F_SUB_W])
          SUB_LIN_TEST:
          return word[F_INJ_LSB+:F_INJ_W] != 0 && (word[F_INJ_LSB+:F_INJ_W] >> L) == 0;
          SUB_IRQ_MASK, SUB_IRQ_CLEAR: return (word[F_IRQ_LSB+:F_IRQ_W] >> IRQ_N) == 0;
          SUB_SET_PERIOD: return word[F_PERIOD_LSB+:F_PERIOD_W] >= PERIOD_MIN;
          SUB_READ_EXT:
          return word[F_XITEM_LSB+:F_XITEM_W] <= XI_STATE2 &&
              !(word[F_XITEM_LSB+:F_XITEM_W] == XI_TRACE_ENTRY &&
                word[F_TINDEX_LSB+:F_TINDEX_W] >= NODES);
          default: return 1;
        endcase
        default: return 1;
      endcase
    endfunction

    function void write_bank(logic [31:0] word);
      int b;
      int n;
      int r;
      int s;
      logic [1:0] kind;
      logic [VAL_W-1:0] value;
      b = int'(word[BANK_BIT]);
      n = int'(word[F_NODE_LSB+:F_NODE_W]);
      s = int'(word[F_SYM_LSB+:F_SYM_W]);
      validated[b] = 0;
      case (word[31:28])
        OPC_CLEAR: clear_bank(b);
        OPC_SET_WEIGHT: begin
          sym_weight[b][s] = W_W'(word[F_WEIGHT_LSB+:F_WEIGHT_W]);
          sym_weight_par[b][s] = ^sym_weight[b][s];
        end
        OPC_SET_YALPHA: begin
          yalpha[b] = NUM_RESP'(word[F_YALPHA_LSB+:F_YALPHA_W]);
          yalpha_par[b] = ^yalpha[b];
        end
        OPC_WR_NODE: begin
          node_used[b][n] = 1;
          node_sync[b][n] = word[F_SYNC_BIT];
          node_sym[b][n] = X_W'(s);
          node_hdr_par[b][n] = 1'b1 ^ node_sync[b][n] ^ (^node_sym[b][n]);
          for (int i = 0; i < NUM_RESP; i++) begin
            branch_kind[b][n][i]  = KIND_NONE;
            branch_value[b][n][i] = '0;
            branch_par[b][n][i]   = 0;
            branch_known[b][n][i] = 1;
          end
        end
        default: begin  // WR_BRANCH; NONE stores value 0
          r = int'(word[F_RESP_LSB+:F_RESP_W]);
          kind = word[F_KIND_LSB+:F_KIND_W];
          value = (kind == KIND_NONE) ? '0 : VAL_W'(word[F_VALUE_LSB+:F_VALUE_W]);
          branch_kind[b][n][r] = kind;
          branch_value[b][n][r] = value;
          branch_par[b][n][r] = (^kind) ^ (^value);
          branch_known[b][n][r] = 1;
        end
      endcase
    endfunction

    // A command word taken in cycle `cycle` (pins of that cycle): the checks in the
    // specification's order (UNKNOWN_OP, RANGE, then the state checks) and its effect.
    function void command(logic [31:0] word, pins_t pins, longint unsigned cycle);
      logic [3:0] opcode;
      logic [3:0] sub;
      int b;
      opcode = word[31:28];
      sub = word[F_SUB_LSB+:F_SUB_W];
      b = int'(word[BANK_BIT]);
      commands++;
      if (opcode == OPC_EXT && sub > SUB_READ_EXT) begin
        error(ERR_UNKNOWN_OP, word);
        return;
      end
      if (!range_ok(word)) begin
        error(ERR_RANGE, word);
        return;
      end
      case (opcode)
        OPC_CLEAR, OPC_SET_WEIGHT, OPC_SET_YALPHA, OPC_WR_NODE, OPC_WR_BRANCH:
        if (b == active) error(ERR_ACTIVE_BANK, word);
        else write_bank(word);
        OPC_SET_BUDGET: budget = int'(word[F_BUDGET_LSB+:F_BUDGET_W]);
        OPC_VALIDATE: begin
          if (word[F_ACTIVE_BIT]) rechecks++;
          expect_cmd(validate(word[F_ACTIVE_BIT] ? active : 1 - active, word[F_ACTIVE_BIT]));
        end
        OPC_SWAP: begin
          if (!validated[1-active]) error(ERR_NOT_VALIDATED, word);
          else if (run_active) swap_pending = 1;
          else begin
            active = 1 - active;
            swaps_now++;
          end
        end
        OPC_RUN: begin
          // busy is high from the cycle after run_start until the RUN's last word is taken:
          // a RUN is in progress in exactly those cycles. The cycle between an accepted RUN
          // and its busy is never used by the stimulus.
          if (run_seen && cycle == run_cycle + 1)
            $fatal(1, "[cycle %0d] soak: stimulus sent RUN in the cycle after a RUN", cycle);
          if (per_active) error(ERR_PERIODIC, word);
          else if (pins.busy) error(ERR_BUSY, word);
          else if (!validated[active]) error(ERR_NO_TREE, word);
          else begin
            if (word[F_PERIODIC_BIT]) begin
              // The arm strobe in the next cycle: the first RUN starts as any RUN does, and the
              // first period start is one period after the strobe.
              per_active = 1;
              per_checks++;
              per_stop  = word[F_STOP_BIT];
              per_count = int'(word[F_COUNT_LSB+:F_COUNT_W]);
              per_next  = cycle + 1 + longint'(period_reg);
            end
            per_run = word[F_PERIODIC_BIT];
            per_aborted = 0;
            if (run_active) $fatal(1, "[cycle %0d] soak: busy low during a RUN", cycle);
            runs++;
            run_cycle  = cycle;
            run_seen   = 1;
            run_active = 1;
            run_quiet  = word[F_QUIET_BIT] || word[F_PERIODIC_BIT];
            if (run_quiet) quiet_runs++;
            repeats_left = int'(word[F_COUNT_LSB+:F_COUNT_W]) - 1;
            completed = 0;
            non_ok = 0;
            first_status = ST_OK;
            first_leaf = 0;
            start_experiment();
            // run_start in the next cycle, the root read and checked in that IDLE cycle, so
            // x is valid in the cycle after.
            first_x_due = exp_state == E_EXPECT_X;
          end
        end
        OPC_ABORT: begin
          if (run_active && repeats_left > 0) aborts_in_run++;
          repeats_left = 0;
          if (per_active) begin
            per_active = 0;
            if (run_active) per_aborted = 1;
            else begin
              // The check's end word when no RUN is in progress.
              sb.add(SRC_WALK, make_summary('0, '0, ST_OK, '0));
              per_zero_summaries++;
            end
          end
        end
        OPC_STATUS: begin
          // Sent only with no RUN in progress, or while the experiment waits for a response
          // the target holds back until this word is on res (walker state and repeats fixed).
          if (idle_now(pins.busy, cycle)) begin
            statuses_idle++;
            expect_cmd(status_word(0));
          end else if (exp_state == E_WAIT_Y) begin
            statuses_running++;
            expect_cmd(status_word(1));
          end else $fatal(1, "[cycle %0d] soak: stimulus sent STATUS outside its windows", cycle);
        end
        OPC_READ: expect_cmd(read_word(word));
        OPC_EXT:
        case (sub)
          SUB_CLEAR_FAIL: begin
            fail = 0;
            bank_error = 0;
          end
          SUB_LIN_TEST: if (recon.active_k == 0) error(ERR_NOT_ARMED, word);
          SUB_SET_PERIOD: period_reg = int'(word[F_PERIOD_LSB+:F_PERIOD_W]);
          SUB_READ_EXT: begin
            ext_reads++;
            expect_cmd(ext_word(word, cycle));
          end
          default: ;  // TRACE_MODE, IRQ_MASK, IRQ_CLEAR: the bench's irq model follows them
        endcase
        default: ;  // NOP, SET_LIN_ROW, SET_LIN: lin_chk's model decodes them
      endcase
    endfunction

    // READ_EXT of the items the stimulus reads: the period register always; the counters only
    // with no periodic check active and no RUN in progress.
    function logic [31:0] ext_word(logic [31:0] word, longint unsigned cycle);
      logic [F_XITEM_W-1:0] item;
      item = word[F_XITEM_LSB+:F_XITEM_W];
      case (item)
        XI_PERIOD: return make_ext_report(item, R_EXT_PAYLOAD_W'(period_reg));
        XI_PER_DONE, XI_PER_FAILED, XI_PER_OVERRUN: begin
          if (per_active || run_active)
            $fatal(1, "[cycle %0d] soak: stimulus read a period counter during a check", cycle);
          return make_ext_report(
              item,
              R_EXT_PAYLOAD_W'(item == XI_PER_DONE ? per_done :
                                                        item == XI_PER_FAILED ? per_failed : 0)
          );
        end
        default:   $fatal(1, "[cycle %0d] soak: stimulus sent READ_EXT %08h", cycle, word);
      endcase
      return '0;
    endfunction

    // A period start of the active check in the coming cycle: its strobe is there and the
    // walker's IDLE cycle sees it, so its RUN starts as one whose word was taken now.
    function void period_tick(longint unsigned cycle);
      if (!per_active || cycle + 1 != per_next) return;
      per_next = per_next + longint'(period_reg);
      if (run_active || boundary_pending)
        $fatal(1, "[cycle %0d] soak: a period start found the RUN going (stimulus)", cycle);
      if (!validated[active]) begin
        // Its RUN cannot start: cancelled at once, the check's last word.
        per_active = 0;
        sb.add(SRC_WALK, make_summary('0, '0, ST_OK, '0));
        per_done++;
        return;
      end
      runs++;
      run_cycle = cycle;
      run_seen = 1;
      run_active = 1;
      run_quiet = 1;
      per_run = 1;
      per_aborted = 0;
      repeats_left = per_count - 1;
      completed = 0;
      non_ok = 0;
      first_status = ST_OK;
      first_leaf = 0;
      start_experiment();
      first_x_due = exp_state == E_EXPECT_X;
    endfunction

    // One cycle of the pins, after the lin_chk model has seen it: the walker's transfers, then
    // the command taken in this cycle (its strobe acts at the end of the next cycle, before any
    // start its boundary allows), then the boundary.
    function void tick(pins_t pins, longint unsigned cycle);
      if (!pins.rst_n) begin
        if (run_active || exp_state != E_NONE) resets++;
        reset_state();
        sb.drop_all();
        last_commits = recon.commits;
        return;
      end
      walker_cycle(pins, cycle);
      if (recon.commits != last_commits) begin
        last_commits   = recon.commits;
        lin_mismatches = 0;
      end else if (recon.exp_valid && recon.exp_mismatch) lin_mismatches++;
      if (pins.cmd_valid && pins.cmd_ready) command(pins.cmd_data, pins, cycle);
      resolve_boundary();
      period_tick(cycle);
      fail |= fail_late;
      bank_error |= bank_error_late;
      fail_late = 0;
      bank_error_late = 0;
    endfunction

    function void report();
      $display(
          "soak: %0d commands, %0d RUNs (%0d quiet), %0d experiments, %0d upsets, %0d resets in a RUN",
          commands, runs, quiet_runs, experiments, upsets, resets);
      $display(
          "soak: verdicts OK %0d NO_MATCH %0d ILLEGAL_Y %0d TIMEOUT %0d BUDGET %0d BANK_ERROR %0d",
          verdicts_by_status[ST_OK], verdicts_by_status[ST_NO_MATCH],
          verdicts_by_status[ST_ILLEGAL_Y], verdicts_by_status[ST_TIMEOUT],
          verdicts_by_status[ST_BUDGET], verdicts_by_status[ST_BANK_ERROR]);
      $display(
          "soak: errors UNKNOWN_OP %0d RANGE %0d ACTIVE_BANK %0d NOT_VALIDATED %0d BUSY %0d NO_TREE %0d NOT_ARMED %0d (PERIODIC below)",
          errors_by_reason[ERR_UNKNOWN_OP], errors_by_reason[ERR_RANGE],
          errors_by_reason[ERR_ACTIVE_BANK], errors_by_reason[ERR_NOT_VALIDATED],
          errors_by_reason[ERR_BUSY], errors_by_reason[ERR_NO_TREE],
          errors_by_reason[ERR_NOT_ARMED]);
      $display(
          "soak: VALIDATE pass %0d BAD_SYMBOL %0d BAD_CHILD %0d NO_ROOT %0d OVER_BUDGET %0d PARITY %0d TABLE_PARITY %0d, %0d re-checks",
          validate_passes, validates_by_reason[VF_BAD_SYMBOL], validates_by_reason[VF_BAD_CHILD],
          validates_by_reason[VF_NO_ROOT], validates_by_reason[VF_OVER_BUDGET],
          validates_by_reason[VF_PARITY], validates_by_reason[VF_TABLE_PARITY], rechecks);
      $display(
          "soak: READ LIN_K %0d NODE %0d BRANCH %0d WEIGHT %0d YALPHA %0d BUDGET %0d ROW_STAGED %0d ROW_ACTIVE %0d",
          reads_by_item[RD_LIN_K], reads_by_item[RD_NODE], reads_by_item[RD_BRANCH],
          reads_by_item[RD_WEIGHT], reads_by_item[RD_YALPHA], reads_by_item[RD_BUDGET],
          reads_by_item[RD_ROW_STAGED], reads_by_item[RD_ROW_ACTIVE]);
      $display(
          "soak: STATUS %0d idle %0d running; ABORT cut %0d RUNs; swaps %0d at once %0d at a boundary; %0d RUNs cut by a cleared flag; %0d stray responses",
          statuses_idle, statuses_running, aborts_in_run, swaps_now, swaps_at_boundary,
          cancels_by_flag, strays_seen);
      $display("soak: %0d experiments ended at a child left unused by a double flip",
               unused_children);
      $display(
          "soak: %0d periodic checks, %0d periods done, %0d failed, %0d all-zero SUMMARY words; %0d PERIODIC errors; %0d READ_EXT",
          per_checks, per_runs_done, per_runs_failed, per_zero_summaries,
          errors_by_reason[ERR_PERIODIC], ext_reads);
    endfunction


    // The soak must have reached every outcome it is there to check; a seed that did not is a
    // failed soak, not a pass.
    function void final_check();
      string missing;
      missing = "";
      for (int s = ST_OK; s <= ST_BANK_ERROR; s++)
      if (s != ST_LIN_MISMATCH && verdicts_by_status[s] == 0)
        missing = {missing, $sformatf(" verdict %0d", s)};
      for (int r = ERR_UNKNOWN_OP; r <= ERR_PERIODIC; r++)
      if (errors_by_reason[r] == 0) missing = {missing, $sformatf(" error %0d", r)};
      for (int r = VF_BAD_SYMBOL; r <= VF_TABLE_PARITY; r++)
      if (validates_by_reason[r] == 0) missing = {missing, $sformatf(" VALIDATE fail %0d", r)};
      if (validate_passes == 0) missing = {missing, " VALIDATE pass"};
      for (int i = 0; i < 8; i++)
      if (reads_by_item[i] == 0) missing = {missing, $sformatf(" READ item %0d", i)};
      if (quiet_runs == 0) missing = {missing, " quiet RUN"};
      if (aborts_in_run == 0) missing = {missing, " ABORT in a RUN"};
      if (swaps_at_boundary == 0) missing = {missing, " SWAP at a boundary"};
      if (statuses_idle == 0 || statuses_running == 0) missing = {missing, " STATUS"};
      if (upsets == 0) missing = {missing, " upset"};
      if (per_checks == 0) missing = {missing, " periodic check"};
      if (per_runs_failed == 0) missing = {missing, " failing period"};
      if (ext_reads == 0) missing = {missing, " READ_EXT"};
      if (missing != "") $fatal(1, "soak: not reached:%s", missing);
    endfunction
  endclass

endpackage

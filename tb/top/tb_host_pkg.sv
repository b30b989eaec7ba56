// tb_host_pkg: the host. Plays a case file (tb/README.rst, "Top-level case files") directive by
// directive: command words on cmd, expectations into the scoreboard, peer settings, resets and
// the linear block's samples.
package tb_host_pkg;
  import twig_seq_pkg::*;
  import tb_common_pkg::*;
  import tb_scoreboard_pkg::*;
  import tb_res_order_pkg::*;
  import tb_target_pkg::*;
  import tb_lin_block_pkg::*;
  import tb_lin_recon_pkg::*;
  import tb_res_monitor_pkg::*;
  import tb_irq_check_pkg::*;
  import tb_port_checker_pkg::*;

  // A wait (cmd_ready, wait, drain, ...) gives up after the cycles the specification allows for
  // what is outstanding as it starts (wait_limit). Its terms, from doc/spec.rst:
  // - walker, "Invariants": every experiment ends within NODES*(TIMEOUT_CYC+2) cycles of its
  //   start, whatever the bank holds and the peers do (the target's stalls, latency and silence);
  // - walker, "RUN bookkeeping": the next experiment of a RUN presents its x two cycles after the
  //   verdict was taken, three with a swap pending; a quiet RUN's SUMMARY follows its last verdict
  //   in the next cycle, and the first experiment starts two cycles after its RUN word;
  // - res_tx: one word a cycle with res_ready high, a word taken valid on res a cycle later, the
  //   grant round robin over three sources: a word waits at most three cycles of a free res;
  //   besides the words expected, res_tx's two-entry buffer and each source may hold one;
  // - validator: VALIDATE is done within NODES+4 cycles of its start, the longest a command holds
  //   cmd_ready low on its own (its strobe, the report and its take add three).
  localparam int RUN_GAP = 3;
  localparam int WORD_CYCLES = 3;
  localparam int WORDS_HELD = 5;
  localparam int COMMAND_EXTRA = 4 + 3;
  localparam int DRAIN_TAIL = 50;

  // Shared per-cycle view: the rising edge that ends a cycle triggers `tick` once every
  // monitor has seen that cycle's pins.
  class tb_sync;
    event tick;
    longint unsigned cycle;
    pins_t pins;
    upset_t upsets[$];  // deposited by the bench module in the middle of the next cycle
  endclass

  class tb_host;
    virtual tb_twig_seq_if vif;
    tb_sync sync;
    tb_scoreboard sb;
    tb_target target;
    tb_lin_block lin;
    tb_lin_recon recon;
    tb_res_monitor monitor;
    tb_res_order order;
    tb_port_checker port_chk;
    tb_irq_check irq_chk;

    string case_path;
    string case_name;
    int fd;
    int line_no;
    int unsigned commands_sent;
    bit lin_background;
    bit response_sync;
    longint unsigned response_cycle;
    // The wait of the case that came closest to its limit: the cycles it took (those the design
    // had) and its limit.
    longint unsigned worst_wait;
    longint unsigned worst_wait_limit;
    logic [M_MAX-1:0] lin_faults[int];

    function new(virtual tb_twig_seq_if vif, tb_sync sync, tb_scoreboard sb, tb_target target,
                 tb_lin_block lin, tb_lin_recon recon, tb_res_monitor monitor, tb_res_order order,
                 tb_port_checker port_chk);
      this.vif = vif;
      this.sync = sync;
      this.sb = sb;
      this.target = target;
      this.lin = lin;
      this.recon = recon;
      this.monitor = monitor;
      this.order = order;
      this.port_chk = port_chk;
      commands_sent = 0;
      line_no = 0;
      response_sync = 0;
      lin_background = 0;
      worst_wait = 0;
      worst_wait_limit = 1;
    endfunction

    task automatic next_cycle();
      @(sync.tick);
    endtask

    // ------------------------------------------------------------ case-file reading
    function void fail(string msg);
      $fatal(1, "%s:%0d: %s", case_path, line_no, msg);
    endfunction

    // Splits the next non-empty line (comments stripped) into tokens; 0 at end of file.
    function automatic int next_tokens(ref string tokens[$]);
      string line;
      string token;
      while (!$feof(
          fd
      )) begin
        line = "";
        if ($fgets(line, fd) == 0) break;
        line_no++;
        tokens.delete();
        token = "";
        for (int i = 0; i < line.len(); i++) begin
          byte ch;
          ch = line[i];
          if (ch == "#") break;
          if (ch == " " || ch == "\t" || ch == "\n" || ch == 8'd13) begin
            if (token.len() > 0) tokens.push_back(token);
            token = "";
          end else token = {token, string'(ch)};
        end
        if (token.len() > 0) tokens.push_back(token);
        if (tokens.size() > 0) return 1;
      end
      return 0;
    endfunction

    function int dec(string token);
      for (int i = 0; i < token.len(); i++)
      if (token[i] < "0" || token[i] > "9") fail($sformatf("'%s' is not a decimal number", token));
      return token.atoi();
    endfunction

    function logic [31:0] hex(string token);
      for (int i = 0; i < token.len(); i++)
      if (!((token[i] >= "0" && token[i] <= "9") || (token[i] >= "a" && token[i] <= "f") ||
            (token[i] >= "A" && token[i] <= "F")))
        fail($sformatf("'%s' is not a hexadecimal word", token));
      if (token.len() > 8) fail($sformatf("'%s' is wider than 32 bits", token));
      return 32'(token.atohex());
    endfunction

    function int signed_dec(string token);
      if (token.len() > 1 && token[0] == "-") return -dec(token.substr(1, token.len() - 1));
      return dec(token);
    endfunction

    // g(k)+d: g(k) is the k-th period start of the check armed last (its arm strobe's cycle
    // plus k periods).
    function longint period_cycle(int index, int offset);
      if (irq_chk.period == 0) fail("no periodic check armed");
      return longint'(irq_chk.arm_cycle) + longint'(index) * longint'(irq_chk.period) +
          longint'(offset);
    endfunction

    // periodwait k d: returns at the edge that ends cycle g(k)+d-1, g(k) being the k-th period
    // start of the check armed last (the arm strobe's cycle plus k periods), so that a cmd
    // line after it is taken in cycle g(k)+d and strobes in g(k)+d+1.
    task automatic period_wait(int index, int offset);
      longint signed target_cycle;
      if (irq_chk.period == 0) fail("periodwait: no periodic check armed");
      target_cycle = period_cycle(index, offset) - 64'sd1;
      if (target_cycle < longint'(sync.cycle))
        fail($sformatf("periodwait: cycle %0d has passed (now %0d)", target_cycle, sync.cycle));
      // A wait for a cycle number: it ends whatever the design does.
      while (longint'(sync.cycle) < target_cycle) next_cycle();
    endtask

    // busy, fail, irq: the pin as sampled at the last edge.
    function void pin_is(string name, logic value, string token);
      if (value !== 1'(dec(token))) fail($sformatf("%s is %0d, expected %s", name, value, token));
    endfunction

    function void need(string tokens[$], int count);
      if (tokens.size() != count)
        fail($sformatf("%s takes %0d operands, %0d given", tokens[0], count - 1, tokens.size() - 1
             ));
    endfunction

    // ------------------------------------------------------------ waiting
    // Experiments that may still have to end before a wait started now is over: those left of a
    // RUN word taken and of the RUN in progress (the running one included); in a periodic check
    // also the next period's RUN, which may be the one that ends the check.
    function longint unsigned experiments_due();
      longint unsigned due;
      due = 0;
      if (port_chk.run_pending)
        due += longint'(port_chk.run_pending_count) * (port_chk.run_pending_periodic ? 2 : 1);
      if (port_chk.in_run) begin
        if (port_chk.remaining > 0) due += longint'(port_chk.remaining);
        if (port_chk.per_mode) due += longint'(port_chk.per_count);
      end
      return due;
    endfunction

    // The period in force: a periodic check's next RUN may start up to one period away (a
    // SET_PERIOD during the check applies from a later period start).
    function longint unsigned period_due();
      int unsigned period_now;
      if (!port_chk.per_mode && !(port_chk.run_pending && port_chk.run_pending_periodic)) return 0;
      period_now = irq_chk.period_in(sync.cycle);
      return longint'((irq_chk.period > period_now) ? irq_chk.period : period_now);
    endfunction

    // The wait limit of a wait started now, from the specification's bounds (the terms at the top
    // of this file), plus the target's latency: a response to an x taken may come that late, also
    // after a TIMEOUT.
    function longint unsigned wait_limit();
      return experiments_due() * longint'(cfg.nodes * (cfg.timeout_cyc + 2) + RUN_GAP) +
          period_due() + longint'(sb.outstanding() + WORDS_HELD) * WORD_CYCLES +
          longint'(cfg.nodes + COMMAND_EXTRA + RUN_GAP + target.latency_max);
    endfunction

    // A cycle the bench spends on its own stimulus, which no design state can hold up: res_ready
    // held low by the random stall with a word on res (at 100 % the stall never ends, so those
    // cycles count), or a linear-block run streaming in the background (it ends by itself).
    function bit bench_stall();
      return lin_background || (sync.pins.res_valid && !sync.pins.res_ready &&
                                monitor.resstall_percent < 100);
    endfunction

    // One cycle of a wait that started with `limit`; `cycles` counts the cycles the design had.
    task automatic wait_cycle(string what, longint unsigned limit, ref longint unsigned cycles);
      if (!bench_stall()) cycles++;
      if (cycles * worst_wait_limit >= worst_wait * limit) begin
        worst_wait = cycles;
        worst_wait_limit = limit;
      end
      if (cycles > limit)
        $fatal(
            1,
            "%s:%0d: %s did not complete within %0d cycles, the spec's bound for what was outstanding (%s, busy=%0d cmd_ready=%0d)",
            case_path,
            line_no,
            what,
            limit,
            sb.pending_str(),
            sync.pins.busy,
            sync.pins.cmd_ready
        );
      next_cycle();
    endtask

    task automatic send_cmd(logic [31:0] word);
      longint unsigned waited;
      longint unsigned limit;
      waited = 0;
      limit  = wait_limit();
      vif.cmd_valid <= 1'b1;
      vif.cmd_data  <= word;
      do
        wait_cycle($sformatf("cmd %08h", word), limit, waited);
      while (!(sync.pins.cmd_valid && sync.pins.cmd_ready));
      commands_sent++;
      if (response_sync) begin
        if (sync.cycle != response_cycle)
          fail($sformatf(
               "cmd %08h taken in cycle %0d, not with the response in cycle %0d",
               word,
               sync.cycle,
               response_cycle
               ));
        response_sync = 0;
      end
      vif.cmd_valid <= 1'b0;
      vif.cmd_data  <= $urandom;
    endtask

    function bit quiet();
      return sb.outstanding() == 0 && !sync.pins.busy && sync.pins.cmd_ready && recon.idle() &&
          !lin_background;
    endfunction

    task automatic drain();
      longint unsigned waited;
      longint unsigned limit;
      waited = 0;
      limit  = wait_limit();
      while (!quiet()) wait_cycle("drain", limit, waited);
      repeat (DRAIN_TAIL) next_cycle();
    endtask

    task automatic wait_words(int src, int unsigned count);
      longint unsigned waited;
      longint unsigned limit;
      waited = 0;
      limit  = wait_limit();
      while (sb.arrived[src] < count)
        wait_cycle($sformatf("wait %s %0d", src_name(src), count), limit, waited);
    endtask

    task automatic apply_reset(int cycles);
      if (cycles < 1) fail("reset needs at least one cycle");
      sb.drop_all();
      vif.rst_n <= 1'b0;
      repeat (cycles) next_cycle();
      vif.rst_n <= 1'b1;
      sb.drop_all();
    endtask

    // ------------------------------------------------------------ linear block
    task automatic drive_sample(logic [L_MAX-1:0] u, int index);
      logic [M_MAX-1:0] y;
      y = lin.output_for(u);
      if (lin_faults.exists(index)) y ^= lin_faults[index];
      vif.lin_valid <= 1'b1;
      vif.lin_u <= u;
      vif.lin_y <= y;
      lin.advance(u);
      next_cycle();
    endtask

    task automatic lin_idle();
      vif.lin_valid <= 1'b0;
      vif.lin_u <= L_MAX'($urandom) & l_mask();
      vif.lin_y <= M_MAX'($urandom) & m_mask();
    endtask

    task automatic lin_run(int samples, int gap_percent);
      // A gap of 100 % would never end; the waits beside a background run rely on its end.
      if (gap_percent >= 100) fail("linrun and linbg take a gap percentage below 100");
      lin.check_complete();
      for (int index = 0; index < samples; index++) begin
        while (gap_percent > 0 && $urandom_range(
            99, 0
        ) < gap_percent) begin
          lin_idle();
          next_cycle();
        end
        drive_sample(L_MAX'($urandom) & l_mask(), index);
      end
      lin_idle();
      lin_faults.delete();
    endtask

    task automatic lin_wait();
      longint unsigned waited;
      longint unsigned limit;
      waited = 0;
      limit  = wait_limit();
      while (lin_background) wait_cycle("linwait", limit, waited);
    endtask

    // linrun in the background: the directives after it run while the samples stream.
    task automatic lin_start(int samples, int gap_percent);
      lin_wait();
      lin_background = 1;
      fork
        begin
          lin_run(samples, gap_percent);
          lin_background = 0;
        end
      join_none
    endtask

    task automatic lin_seq(string tokens[$]);
      lin.check_complete();
      for (int index = 0; index + 1 < tokens.size(); index++)
        drive_sample(L_MAX'(tb_lin_block::bits_of(tokens[index+1], cfg.l, "linseq input")), index);
      lin_idle();
      lin_faults.delete();
    endtask

    // ------------------------------------------------------------ storage upsets
    // upset <array> <bank> [<node or symbol>] [<slot>] [<bit>]: one stored bit of tree_bank
    // flipped in the middle of the next cycle (after a cmd line: the cycle after its word
    // was taken). The operands each array takes are those of its index shape.
    task automatic upset(string tokens[$]);
      upset_t request;
      int indices;
      int width;
      string name;
      if (tokens.size() < 3) fail("upset needs an array and a bank");
      name = tokens[1];
      request.index = 0;
      request.slot = 0;
      request.bit_index = 0;
      case (name)
        "node_used": begin
          request.array = UP_NODE_USED;
          indices = 1;
          width = 1;
        end
        "node_sync": begin
          request.array = UP_NODE_SYNC;
          indices = 1;
          width = 1;
        end
        "node_sym": begin
          request.array = UP_NODE_SYM;
          indices = 1;
          width = cfg.x_w;
        end
        "node_hdr_par": begin
          request.array = UP_NODE_HDR_PAR;
          indices = 1;
          width = 1;
        end
        "branch_kind": begin
          request.array = UP_BRANCH_KIND;
          indices = 2;
          width = 2;
        end
        "branch_value": begin
          request.array = UP_BRANCH_VALUE;
          indices = 2;
          width = cfg.val_w;
        end
        "branch_par": begin
          request.array = UP_BRANCH_PAR;
          indices = 2;
          width = 1;
        end
        "sym_weight": begin
          request.array = UP_SYM_WEIGHT;
          indices = 1;
          width = cfg.w_w;
        end
        "sym_weight_par": begin
          request.array = UP_SYM_WEIGHT_PAR;
          indices = 1;
          width = 1;
        end
        "yalpha": begin
          request.array = UP_YALPHA;
          indices = 0;
          width = cfg.num_resp;
        end
        "yalpha_par": begin
          request.array = UP_YALPHA_PAR;
          indices = 0;
          width = 1;
        end
        default: fail($sformatf("upset: unknown array '%s'", name));
      endcase
      need(tokens, 3 + indices + (width > 1 ? 1 : 0));
      request.bank = dec(tokens[2]);
      if (request.bank >= NUM_BANKS) fail("upset: bank outside 0..1");
      if (indices >= 1) request.index = dec(tokens[3]);
      if (indices >= 2) request.slot = dec(tokens[4]);
      if (width > 1) request.bit_index = dec(tokens[3+indices]);
      if (indices >= 1 && request.index >= (name.substr(0, 2) == "sym" ? cfg.num_sym : cfg.nodes))
        fail("upset: index outside the array");
      if (request.slot >= cfg.num_resp || request.bit_index >= width)
        fail("upset: slot or bit outside");
      sync.upsets.push_back(request);
    endtask

    // ------------------------------------------------------------ directives
    task automatic read_table(string tokens[$]);
      int states;
      int inputs;
      int outputs;
      int next_tab[];
      int out_tab[];
      bit seen[];
      string entry[$];
      need(tokens, 4);
      states  = dec(tokens[1]);
      inputs  = dec(tokens[2]);
      outputs = dec(tokens[3]);
      if (states < 1 || inputs < 1 || outputs < 1) fail("empty table");
      next_tab = new[states * inputs];
      out_tab = new[states * inputs];
      seen = new[states * inputs];
      for (int i = 0; i < states * inputs; i++) begin
        int state;
        int x;
        if (!next_tokens(entry)) fail("end of file inside a table");
        if (entry[0] != "t") fail("table needs exactly states*inputs t lines");
        need(entry, 5);
        state = dec(entry[1]);
        x = dec(entry[2]);
        // Output "m": the target takes the symbol and never answers.
        if (state >= states || x >= inputs || dec(
                entry[3]
            ) >= states || (entry[4] != "m" && dec(
                entry[4]
            ) >= outputs))
          fail("t entry outside the table");
        if (seen[state*inputs+x]) fail("t entry given twice");
        seen[state*inputs+x] = 1;
        next_tab[state*inputs+x] = dec(entry[3]);
        out_tab[state*inputs+x] = (entry[4] == "m") ? -1 : dec(entry[4]);
      end
      drain();
      target.set_table(states, inputs, outputs, next_tab, out_tab);
    endtask

    task automatic directive(string tokens[$], ref bit finished);
      string op;
      op = tokens[0];
      case (op)
        "table": read_table(tokens);
        "t": fail("t line outside a table");
        "init": begin
          need(tokens, 2);
          drain();
          target.set_state(dec(tokens[1]));
        end
        "latency": begin
          need(tokens, 3);
          target.set_latency(dec(tokens[1]), dec(tokens[2]));
        end
        "xstall": begin
          need(tokens, 2);
          target.xstall_percent = dec(tokens[1]);
        end
        "resstall": begin
          need(tokens, 2);
          monitor.resstall_percent = dec(tokens[1]);
        end
        "mute": begin
          need(tokens, 2);
          target.mute_left = dec(tokens[1]);
        end
        "illegal": begin
          need(tokens, 3);
          if (dec(tokens[1]) >= cfg.num_resp) fail("illegal value does not fit y_data");
          target.illegal_value = dec(tokens[1]);
          target.illegal_left  = dec(tokens[2]);
        end
        "cmd": begin
          need(tokens, 2);
          send_cmd(hex(tokens[1]));
        end
        "expect": begin
          int src;
          logic [31:0] word;
          need(tokens, 3);
          src  = src_from_name(tokens[1]);
          word = hex(tokens[2]);
          if (src < 0) fail($sformatf("unknown source '%s'", tokens[1]));
          if (word_source(word) != src)
            fail($sformatf(
                 "word %08h (%s) does not come from source %s", word, word_str(word), tokens[1]));
          sb.add(src, word);
        end
        "wait": begin
          int src;
          need(tokens, 3);
          src = src_from_name(tokens[1]);
          if (src < 0) fail($sformatf("unknown source '%s'", tokens[1]));
          wait_words(src, dec(tokens[2]));
        end
        "drain": begin
          need(tokens, 1);
          drain();
        end
        "latency_check": begin
          need(tokens, 1);
          monitor.latency_on = 1;
        end
        "reset": begin
          need(tokens, 2);
          apply_reset(dec(tokens[1]));
        end
        "linsys": begin
          need(tokens, 4);
          lin.define(dec(tokens[1]), dec(tokens[2]), dec(tokens[3]));
        end
        "A", "B", "C", "D": begin
          need(tokens, 2);
          lin.add_row(op, tokens[1]);
        end
        "linstate": begin
          need(tokens, 2);
          lin.set_state(tokens[1]);
        end
        "lin_rows": begin
          logic [WIN_BITS_MAX-1:0] rows[L_MAX];
          need(tokens, 2 + cfg.l);
          foreach (rows[i]) rows[i] = '0;
          for (int i = 0; i < cfg.l; i++) begin
            logic [31:0] mask;
            mask = hex(tokens[2+i]);
            if ((mask >> cfg.win_bits) != 0) fail("lin_rows mask wider than M*K_MAX");
            rows[i] = mask[WIN_BITS_MAX-1:0];
          end
          recon.set_case_rows(dec(tokens[1]), rows);
        end
        "linrun": begin
          need(tokens, 3);
          lin_wait();
          lin_run(dec(tokens[1]), dec(tokens[2]));
        end
        "linseq": begin
          if (tokens.size() < 2) fail("linseq needs at least one input");
          lin_wait();
          lin_seq(tokens);
        end
        "linfault": begin
          logic [31:0] mask;
          need(tokens, 3);
          mask = hex(tokens[2]);
          if ((mask >> cfg.m) != 0) fail("linfault mask wider than M");
          lin_faults[dec(tokens[1])] = mask[M_MAX-1:0];
        end
        // Bench-only directives for the hand-written cases (marked in tb/README.rst).
        "lin_calc": begin
          need(tokens, 2);
          recon.hand_words.push_back(hex(tokens[1]));
        end
        "at_response": begin
          int unsigned base;
          longint unsigned waited;
          longint unsigned limit;
          int offset;
          if (tokens.size() != 2 && tokens.size() != 3) fail("at_response takes 1 or 2 operands");
          offset = (tokens.size() == 3) ? dec(tokens[2]) : 0;
          base   = target.responses_sent;
          waited = 0;
          limit  = wait_limit();
          while (!(target.y_valid_next && target.responses_sent + 1 == base + dec(
              tokens[1]
          )))
          wait_cycle("at_response", limit, waited);
          repeat (offset) next_cycle();
          response_sync  = 1;
          response_cycle = sync.cycle + 1;
        end
        "upset": upset(tokens);
        // wupset cand_value <slot> <bit> | wcopy <symbol> <bit> | ycopy <bit>: one bit of the
        // walker's candidate or checked-copy registers flipped in the middle of the next cycle.
        "wupset": begin
          upset_t request;
          request.bank  = 0;
          request.index = 0;
          request.slot  = 0;
          if (tokens.size() < 3) fail("wupset needs a register and a bit");
          case (tokens[1])
            "cand_value": begin
              need(tokens, 4);
              request.array = UP_W_CAND_VALUE;
              request.slot = dec(tokens[2]);
              request.bit_index = dec(tokens[3]);
              if (request.slot >= cfg.num_resp || request.bit_index >= cfg.val_w)
                fail("wupset: slot or bit outside");
            end
            "wcopy": begin
              need(tokens, 4);
              request.array = UP_W_WCOPY;
              request.index = dec(tokens[2]);
              request.bit_index = dec(tokens[3]);
              if (request.index >= cfg.num_sym || request.bit_index >= cfg.w_w)
                fail("wupset: symbol or bit outside");
            end
            "ycopy": begin
              need(tokens, 3);
              request.array = UP_W_YCOPY;
              request.bit_index = dec(tokens[2]);
              if (request.bit_index >= cfg.num_resp) fail("wupset: bit outside");
            end
            default: fail($sformatf("wupset: unknown register '%s'", tokens[1]));
          endcase
          port_chk.register_upset = 1;
          sync.upsets.push_back(request);
        end
        "periodwait": begin
          need(tokens, 3);
          period_wait(dec(tokens[1]), signed_dec(tokens[2]));
        end
        "per_starts": begin
          port_chk.expected_starts.delete();
          for (int i = 1; i < tokens.size(); i++)
          port_chk.expected_starts.push_back(dec(tokens[i]));
        end
        "per_overruns": begin
          int indices[$];
          for (int i = 1; i < tokens.size(); i++) indices.push_back(dec(tokens[i]));
          irq_chk.plan_overruns(indices);
        end
        "walkat": begin
          longint wanted;
          need(tokens, 3);
          wanted = period_cycle(dec(tokens[1]), signed_dec(tokens[2]));
          if (wanted <= longint'(sync.cycle))
            fail($sformatf("walkat: cycle %0d has passed (now %0d)", wanted, sync.cycle));
          port_chk.walk_at.push_back(wanted);
        end
        "busy": begin
          need(tokens, 2);
          pin_is(op, sync.pins.busy, tokens[1]);
        end
        "irq": begin
          need(tokens, 2);
          pin_is(op, sync.pins.irq, tokens[1]);
        end
        "order": begin
          if (tokens.size() < 2) fail("order needs at least one source");
          for (int i = 1; i < tokens.size(); i++) begin
            if (src_from_name(tokens[i]) < 0) fail($sformatf("unknown source '%s'", tokens[i]));
            order.add_order(src_from_name(tokens[i]));
          end
        end
        "contention": begin
          int mask;
          need(tokens, 2);
          mask = 0;
          for (int i = 0; i < tokens[1].len(); i++) begin
            int src;
            src = src_from_name(tokens[1].substr(i, i));
            if (src < 0) fail($sformatf("unknown source in '%s'", tokens[1]));
            mask |= 1 << src;
          end
          if (!order.contention_seen(mask))
            fail($sformatf("no grant with exactly sources %s requesting at once", tokens[1]));
        end
        "fail": begin
          need(tokens, 2);
          pin_is(op, sync.pins.fail, tokens[1]);
        end
        "xdelay": begin
          need(tokens, 2);
          if (dec(tokens[1]) < 1) fail("xdelay needs at least 1");
          target.x_delay = dec(tokens[1]);
          target.x_valid_cycles = 0;
        end
        "spurious": begin
          need(tokens, 2);
          if (dec(tokens[1]) >= cfg.num_resp) fail("spurious value does not fit y_data");
          target.add_spurious(dec(tokens[1]), sync.cycle);
        end
        "linbg": begin
          need(tokens, 3);
          lin_start(dec(tokens[1]), dec(tokens[2]));
        end
        "linwait": begin
          need(tokens, 1);
          lin_wait();
        end
        "idle": begin
          need(tokens, 2);
          repeat (dec(tokens[1])) next_cycle();
        end
        "end": begin
          need(tokens, 1);
          drain();
          finished = 1;
        end
        default: fail($sformatf("unknown directive '%s'", op));
      endcase
    endtask

    function void report();
      $display(
          "host: the wait closest to its limit took %0d cycles of %0d (res stalls and background lin excepted)",
          worst_wait, worst_wait_limit);
    endfunction

    task automatic run_case(string path);
      string tokens[$];
      bit finished;
      int slash;
      case_path = path;
      case_name = path;
      slash = -1;
      for (int i = 0; i < path.len(); i++) if (path[i] == "/") slash = i;
      case_name = path.substr(slash + 1, path.len() - 1);
      if (case_name.len() > 5 && case_name.substr(
              case_name.len() - 5, case_name.len() - 1
          ) == ".case")
        case_name = case_name.substr(0, case_name.len() - 6);
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open case file '%s'", path);
      finished = 0;
      while (!finished) begin
        if (!next_tokens(tokens)) $fatal(1, "%s: ends without 'end'", path);
        directive(tokens, finished);
      end
      $fclose(fd);
      if (sb.outstanding() != 0)
        $fatal(1, "%s: expectations left at end: %s", path, sb.pending_str());
      if (recon.hand_words.size() != 0)
        $fatal(1, "%s: %0d lin_calc words never computed", path, recon.hand_words.size());
    endtask
  endclass

endpackage

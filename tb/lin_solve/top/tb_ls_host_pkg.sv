// tb_ls_host_pkg: the host of the lin_solve top-level bench. Plays a case file
// (tb/lin_solve/top/README.rst) directive by directive: command words on cmd, at free or at
// exact cycles, expectations into the monitor, the linear block's tap samples with their gaps
// and output faults, res back-pressure or a res hold up to a given cycle, and resets.
package tb_ls_host_pkg;
  import tb_ls_common_pkg::*;
  import tb_ls_block_pkg::*;
  import tb_ls_monitor_pkg::*;

  localparam int WAIT_LIMIT = 100_000;  // longest single wait before the bench gives up
  localparam int DRAIN_TAIL = 20;

  // The per-cycle view shared by the host and the tap stream: `tick` fires once the monitor
  // has seen the cycle that just ended.
  class tb_ls_sync;
    event   tick;
    longint cycle;
    pins_t  pins;
  endclass

  // One queued tap sample: idle cycles before it, u, y as on the tap, and the output fault the
  // case put into y.
  typedef struct {
    int gap;
    logic [TAP_W-1:0] u;
    logic [TAP_W-1:0] y;
    logic [TAP_W-1:0] fault;
    int line;
  } tap_sample_t;

  class tb_ls_host;
    tb_ls_sync sync;
    tb_ls_drive drive;
    tb_ls_monitor monitor;
    tb_ls_block block;
    int n_param;
    int m_param;
    int l_param;
    int t_max_param;
    int timeout_param;

    string case_path;
    string case_name;
    int fd;
    int line_no;
    longint last_cmd_cycle;
    longint base;  // time base of the last `go`
    tap_sample_t queued[$];
    bit stream_busy;
    // Timing directives wait for the next expect line.
    longint pending_valid_at;
    int pending_target[4];
    bit pending_target_on;
    int commands_sent;
    int samples_driven;

    function new(tb_ls_sync sync, tb_ls_drive drive, tb_ls_monitor monitor, int n_param,
                 int m_param, int l_param, int t_max_param, int timeout_param);
      this.sync = sync;
      this.drive = drive;
      this.monitor = monitor;
      this.n_param = n_param;
      this.m_param = m_param;
      this.l_param = l_param;
      this.t_max_param = t_max_param;
      this.timeout_param = timeout_param;
      block = new();
      stream_busy = 0;
      pending_valid_at = -1;
      pending_target_on = 0;
      commands_sent = 0;
      samples_driven = 0;
      last_cmd_cycle = -1;
      base = -1;
    endfunction

    task automatic next_cycle();
      @(sync.tick);
    endtask

    // ------------------------------------------------------------ case-file reading
    function void fail(string msg);
      $fatal(1, "%s:%0d: %s", case_path, line_no, msg);
    endfunction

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

    function logic [31:0] hex_fits(string token, int width, string what);
      logic [31:0] value;
      value = hex(token);
      if (width < 32 && (value >> width) != 0)
        fail($sformatf("%s %s is wider than %0d bits", what, token, width));
      return value;
    endfunction

    function void need(string tokens[$], int count);
      if (tokens.size() != count)
        fail($sformatf("%s takes %0d operands, %0d given", tokens[0], count - 1, tokens.size() - 1
             ));
    endfunction

    function byte kind_of(string token);
      if (token != "n" && token != "r" && token != "o")
        fail($sformatf("command kind '%s' is not n, r or o", token));
      return token[0];
    endfunction

    // ------------------------------------------------------------ waiting and commands
    task automatic wait_step(string what, ref int unsigned waited);
      waited++;
      if (waited > WAIT_LIMIT)
        fail($sformatf(
             "%s not done within %0d cycles (%s, busy=%0d cmd_ready=%0d)",
             what,
             WAIT_LIMIT,
             monitor.pending_str(),
             sync.pins.busy,
             sync.pins.cmd_ready
             ));
      next_cycle();
    endtask

    function void idle_cmd();
      drive.cmd_valid = 0;
      drive.cmd_data  = $urandom;
      drive.cmd_kind  = "n";
    endfunction

    // A command whenever cmd_ready lets it in.
    task automatic send_cmd(logic [31:0] word, byte kind);
      int unsigned waited;
      waited = 0;
      drive.cmd_valid = 1;
      drive.cmd_data = word;
      drive.cmd_kind = kind;
      do
        wait_step($sformatf("cmd %08h", word), waited);
      while (!(sync.pins.cmd_valid && sync.pins.cmd_ready));
      last_cmd_cycle = sync.cycle;
      commands_sent++;
      idle_cmd();
    endtask

    // A command taken exactly in cycle base + offset: it is offered in that cycle only.
    task automatic send_at(longint offset, logic [31:0] word, byte kind);
      longint due;
      int unsigned waited;
      if (base < 0) fail("'at' before any 'go'");
      due = base + offset;
      if (sync.cycle > due - 1)
        fail($sformatf(
             "command for cycle %0d (base+%0d) comes too late, now %0d", due, offset, sync.cycle));
      waited = 0;
      while (sync.cycle < due - 1) wait_step("at", waited);
      drive.cmd_valid = 1;
      drive.cmd_data  = word;
      drive.cmd_kind  = kind;
      next_cycle();
      if (!(sync.pins.cmd_valid && sync.pins.cmd_ready))
        fail($sformatf("command %08h not taken in cycle base+%0d: cmd_ready low", word, offset));
      last_cmd_cycle = sync.cycle;
      commands_sent++;
      idle_cmd();
    endtask

    function bit quiet();
      return monitor.outstanding() == 0 && !sync.pins.busy && sync.pins.cmd_ready &&
          !stream_busy && !monitor.reply_due;
    endfunction

    task automatic drain();
      int unsigned waited;
      waited = 0;
      while (!quiet()) wait_step("drain", waited);
      repeat (DRAIN_TAIL) next_cycle();
    endtask

    task automatic apply_reset(int cycles);
      if (cycles < 1) fail("reset needs at least one cycle");
      drive.rst_n = 0;
      repeat (cycles) next_cycle();
      drive.rst_n = 1;
    endtask

    // ------------------------------------------------------------ tap
    function void tap_idle();
      drive.lin_valid = 0;
      drive.lin_u = TAP_W'($urandom);
      drive.lin_y = TAP_W'($urandom);
    endfunction

    // Drives one queued sample in the next cycle; the bench's block must agree with the case on
    // every output bit the block has.
    function void tap_sample(tap_sample_t sample);
      logic [TAP_W-1:0] good;
      logic [TAP_W-1:0] mask;
      good = block.output_for(sample.u);
      mask = block.output_mask();
      if (((sample.y ^ sample.fault) & mask) !== good)
        $fatal(
            1,
            "%s:%0d: tap y %02h with fault %02h, the bench's block gives %02h",
            case_path,
            sample.line,
            sample.y,
            sample.fault,
            good
        );
      drive.lin_valid = 1;
      drive.lin_u = sample.u;
      drive.lin_y = sample.y;
      block.advance(sample.u);
      samples_driven++;
    endfunction

    // The queued samples from cycle `base` on, in the background.
    task automatic stream(tap_sample_t samples[$]);
      foreach (samples[k]) begin
        repeat (samples[k].gap) begin
          tap_idle();
          next_cycle();
        end
        tap_sample(samples[k]);
        next_cycle();
      end
      tap_idle();
      stream_busy = 0;
    endtask

    task automatic go();
      tap_sample_t samples[$];
      int unsigned waited;
      waited = 0;
      while (stream_busy) wait_step("the previous tap stream", waited);
      base = sync.cycle + 1;
      samples = queued;
      queued.delete();
      stream_busy = 1;
      fork
        stream(samples);
      join_none
    endtask

    // ------------------------------------------------------------ directives
    function void add_expect(logic [31:0] word);
      tb_ls_expect item;
      item = new(word, line_no);
      if (pending_valid_at >= 0) item.valid_at = pending_valid_at;
      if (pending_target_on) begin
        if (word[31:28] != T_HEADER) fail("target applies to a HEADER");
        item.target_limit = pending_target[0];
        item.target_t = pending_target[1];
        item.target_m = pending_target[2];
        item.target_n = pending_target[3];
        item.target_ref = last_cmd_cycle;
      end
      pending_valid_at  = -1;
      pending_target_on = 0;
      monitor.add(item);
    endfunction

    task automatic directive(string tokens[$], ref bit finished);
      string op;
      op = tokens[0];
      case (op)
        "params": begin
          need(tokens, 6);
          if (dec(
                  tokens[1]
              ) != n_param || dec(
                  tokens[2]
              ) != m_param || dec(
                  tokens[3]
              ) != l_param || dec(
                  tokens[4]
              ) != t_max_param || dec(
                  tokens[5]
              ) != timeout_param)
            fail($sformatf(
                 "case for other parameters: bench built with N=%0d M=%0d L=%0d T_MAX=%0d CAPTURE_TIMEOUT=%0d",
                 n_param,
                 m_param,
                 l_param,
                 t_max_param,
                 timeout_param
                 ));
        end
        "params_min": begin
          // Hand-written cases run at every parameter set that holds their dimensions.
          need(tokens, 5);
          if (dec(
                  tokens[1]
              ) > n_param || dec(
                  tokens[2]
              ) > m_param || dec(
                  tokens[3]
              ) > l_param || dec(
                  tokens[4]
              ) > t_max_param)
            fail($sformatf(
                 "case needs larger parameters than N=%0d M=%0d L=%0d T_MAX=%0d",
                 n_param,
                 m_param,
                 l_param,
                 t_max_param
                 ));
        end
        "block": begin
          need(tokens, 4);
          if (dec(tokens[1]) > STATE_W || dec(tokens[2]) > m_param || dec(tokens[3]) > l_param)
            fail("block larger than the tap");
          block.define(dec(tokens[1]), dec(tokens[2]), dec(tokens[3]));
        end
        "A", "B", "C", "D": begin
          int index;
          need(tokens, 3);
          index = dec(tokens[1]);
          if (op == "A" || op == "B") begin
            if (index >= block.n) fail("row beyond the block's n");
            if (op == "A") block.a_rows[index] = STATE_W'(hex_fits(tokens[2], block.n, "A row"));
            else block.b_rows[index] = TAP_W'(hex_fits(tokens[2], block.l, "B row"));
          end else begin
            if (index >= block.m) fail("row beyond the block's m");
            if (op == "C") block.c_rows[index] = STATE_W'(hex_fits(tokens[2], block.n, "C row"));
            else block.d_rows[index] = TAP_W'(hex_fits(tokens[2], block.l, "D row"));
          end
        end
        "state": begin
          need(tokens, 2);
          block.state = STATE_W'(hex_fits(tokens[1], block.n, "state"));
        end
        "resstall": begin
          need(tokens, 2);
          monitor.resstall_percent = dec(tokens[1]);
        end
        "res_low_until": begin
          longint hold_end;
          need(tokens, 2);
          if (base < 0) fail("'res_low_until' before any 'go'");
          hold_end = base + dec(tokens[1]);
          if (hold_end <= sync.cycle + 1)
            fail($sformatf(
                 "res_low_until cycle %0d (base+%s) is not after the next cycle, now %0d",
                 hold_end,
                 tokens[1],
                 sync.cycle
                 ));
          // The monitor has already chosen res_ready for the next cycle: the hold starts there.
          monitor.res_low_until = hold_end;
          drive.res_ready = 0;
        end
        "cmd": begin
          need(tokens, 3);
          send_cmd(hex(tokens[1]), kind_of(tokens[2]));
        end
        "at": begin
          need(tokens, 4);
          send_at(dec(tokens[1]), hex(tokens[2]), kind_of(tokens[3]));
        end
        "expect": begin
          need(tokens, 2);
          add_expect(hex(tokens[1]));
        end
        "valid_at": begin
          need(tokens, 2);
          if (last_cmd_cycle < 0) fail("valid_at before any command");
          pending_valid_at = last_cmd_cycle + dec(tokens[1]);
        end
        "valid_at_stream": begin
          need(tokens, 2);
          if (base < 0) fail("valid_at_stream before any 'go'");
          pending_valid_at = base + dec(tokens[1]);
        end
        "target": begin
          need(tokens, 5);
          foreach (pending_target[k]) pending_target[k] = dec(tokens[k+1]);
          pending_target_on = 1;
        end
        "capture_measure": begin
          tb_ls_expect item;
          need(tokens, 1);
          item = monitor.last_operation();
          if (item == null || item.word[31:28] != T_CAPTURE)
            fail("capture_measure follows the expect line of a CAPTURE word");
          item.measure_capture = 1;
          item.capture_ref = last_cmd_cycle;
        end
        "tap": begin
          tap_sample_t sample;
          need(tokens, 5);
          sample.gap = dec(tokens[1]);
          sample.u = TAP_W'(hex_fits(tokens[2], l_param, "tap u"));
          sample.y = TAP_W'(hex_fits(tokens[3], m_param, "tap y"));
          sample.fault = TAP_W'(hex_fits(tokens[4], m_param, "tap fault"));
          sample.line = line_no;
          queued.push_back(sample);
        end
        "go": begin
          need(tokens, 1);
          go();
        end
        "tapwait": begin
          int unsigned waited;
          need(tokens, 1);
          waited = 0;
          while (stream_busy) wait_step("tapwait", waited);
        end
        "drain": begin
          need(tokens, 1);
          drain();
        end
        "idle": begin
          need(tokens, 2);
          repeat (dec(tokens[1])) next_cycle();
        end
        "reset": begin
          need(tokens, 2);
          apply_reset(dec(tokens[1]));
        end
        "end": begin
          need(tokens, 1);
          drain();
          finished = 1;
        end
        default: fail($sformatf("unknown directive '%s'", op));
      endcase
    endtask

    task automatic run_case(string path);
      string tokens[$];
      bit finished;
      int slash;
      case_path = path;
      slash = -1;
      for (int i = 0; i < path.len(); i++) if (path[i] == "/") slash = i;
      case_name = path.substr(slash + 1, path.len() - 1);
      if (case_name.len() > 5 && case_name.substr(
              case_name.len() - 5, case_name.len() - 1
          ) == ".case")
        case_name = case_name.substr(0, case_name.len() - 6);
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open case file '%s'", path);
      line_no  = 0;
      finished = 0;
      if (!next_tokens(tokens) || (tokens[0] != "params" && tokens[0] != "params_min"))
        $fatal(1, "%s: the first directive must be 'params' or 'params_min'", path);
      directive(tokens, finished);
      while (!finished) begin
        if (!next_tokens(tokens)) $fatal(1, "%s: ends without 'end'", path);
        directive(tokens, finished);
      end
      $fclose(fd);
      if (monitor.outstanding() != 0)
        $fatal(1, "%s: expectations left at the end: %s", path, monitor.pending_str());
      if (queued.size() != 0) $fatal(1, "%s: tap samples queued and never played", path);
    endtask
  endclass

endpackage

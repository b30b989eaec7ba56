// tb_ls_cmd: unit bench of ls_cmd. A host sends command words; stand-ins for ls_capture and
// ls_report answer the strobes, end operations and take replies with random back-pressure; a
// reference model written from doc/lin_solve.rst ("Command encoding", "Result words", "Error
// policy", "Command flow", "ls_cmd") predicts every output of the unit in every cycle.
module tb_ls_cmd #(
    parameter int N = 8,
    parameter int M = 4,
    parameter int L = 2,
    parameter int T_MAX = 16
);
  import tb_unit_pkg::*;
  import lin_solve_pkg::*;

  localparam int WATCHDOG_CYC = 2_000_000;
  localparam int ERROR_SATURATE = 255;

  // ---------------------------------------------------------------- clock, reset, unit
  tb_clk_rst_if #(.WATCHDOG_CYC(WATCHDOG_CYC)) cr ();
  logic clk;
  logic rst_n;
  assign clk   = cr.clk;
  assign rst_n = cr.rst_n;

  logic cmd_valid;
  logic cmd_ready;
  logic [CMD_W-1:0] cmd_data;
  logic busy;

  ls_ctl_if ctl ();
  ls_cfg_if #(
      .N(N),
      .M(M),
      .L(L)
  ) cfg ();
  ls_cap_if cap ();
  ls_win_if #(
      .M(M),
      .L(L)
  ) win ();
  ls_word_if rep ();

  ls_cmd #(
      .N(N),
      .M(M),
      .L(L),
      .T_MAX(T_MAX)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd_data(cmd_data),
      .busy(busy),
      .ctl(ctl.cmd),
      .cfg(cfg.cmd),
      .cap(cap.cmd),
      .win(win.reader),
      .rep(rep.src)
  );

  // ---------------------------------------------------------------- the window read port
  // The bench's window: the second read port answers in the same cycle from this array.
  logic [L-1:0] win_u[T_MAX];
  logic [M-1:0] win_y[T_MAX];

  always_comb begin
    win.rd_u = '0;
    win.rd_y = '0;
    if (!$isunknown(win.rd_index) && int'(win.rd_index) < T_MAX) begin
      win.rd_u = win_u[win.rd_index];
      win.rd_y = win_y[win.rd_index];
    end
  end

  function automatic int rnd(int lo, int hi);
    return $urandom_range(hi, lo);
  endfunction

  function automatic bit chance(int percent);
    return rnd(0, 99) < percent;
  endfunction

  // ---------------------------------------------------------------- reference model
  logic [N-1:0] ref_a[N];
  logic [L-1:0] ref_b[N];
  logic [N-1:0] ref_c[M];
  logic [L-1:0] ref_d[M];
  int ref_n;
  int ref_m;
  int ref_l;
  int ref_winlen;
  int ref_errors;
  op_state_t ref_op;
  bit ref_rep_valid;
  logic [CMD_W-1:0] ref_rep_data;
  bit ref_cap_start;
  bit ref_solve_start;
  bit ref_abort;
  int ref_cap_len;
  bit ref_cap_len_known;  // a capture has started since reset: cap_len is defined
  logic [ERR_W-1:0] last_reason;  // of the last command taken
  logic [CMD_W-1:0] last_reply;  // the reply word of the last command taken, if any
  bit model_on;  // a reset has been seen: the unit's outputs are defined
  int n_taken;
  int n_reason[6];
  int n_opcode[16];
  int n_read_target[8];
  int n_replies;
  int n_resets;
  int n_abort_phase[5];  // idle, capture, capture ended, solve, the op_done cycle
  int n_reset_phase[3];  // a reply waiting, in a capture, in a solve

  function automatic void model_reset();
    for (int r = 0; r < N; r++) begin
      ref_a[r] = '0;
      ref_b[r] = '0;
    end
    for (int i = 0; i < M; i++) begin
      ref_c[i] = '0;
      ref_d[i] = '0;
    end
    ref_n = 0;
    ref_m = 0;
    ref_l = 0;
    ref_winlen = 0;
    ref_errors = 0;
    ref_op = OP_IDLE;
    ref_rep_valid = 1'b0;
    ref_rep_data = '0;
    ref_cap_start = 1'b0;
    ref_solve_start = 1'b0;
    ref_abort = 1'b0;
    ref_cap_len_known = 1'b0;
  endfunction

  // The checks of "Code tables" in their order: the first that fails names the reason.
  function automatic logic [ERR_W-1:0] reason_of(logic [CMD_W-1:0] word, bit is_busy);
    logic [OPC_W-1:0] opc;
    int row;
    int smask;
    int imask;
    opc   = word[31:28];
    row   = int'(word[20:16]);
    smask = int'(word[15:0]);
    imask = int'(word[7:0]);
    if (opc >= 4'hC) return ERR_UNKNOWN_OP;
    case (opc)
      OPC_SET_DIM:
      if (int'(word[20:16]) > N || int'(word[11:8]) > M || int'(word[3:0]) > L) return ERR_RANGE;
      OPC_WR_A: if (row >= N || (smask >> N) != 0) return ERR_RANGE;
      OPC_WR_B: if (row >= N || (imask >> L) != 0) return ERR_RANGE;
      OPC_WR_C: if (row >= M || (smask >> N) != 0) return ERR_RANGE;
      OPC_WR_D: if (row >= M || (imask >> L) != 0) return ERR_RANGE;
      OPC_CAPTURE: if (word[5:0] == 0 || int'(word[5:0]) > T_MAX) return ERR_RANGE;
      OPC_READ: begin
        case (word[26:24])
          RD_A, RD_B: if (row >= N) return ERR_RANGE;
          RD_C, RD_D: if (row >= M) return ERR_RANGE;
          RD_SAMPLE: if (row >= ref_winlen) return ERR_RANGE;
          RD_DIM: ;
          default: return ERR_RANGE;
        endcase
      end
      default: ;
    endcase
    if (is_busy && (opc == OPC_CLEAR || opc == OPC_SET_DIM || opc == OPC_WR_A ||
                    opc == OPC_WR_B || opc == OPC_WR_C || opc == OPC_WR_D ||
                    opc == OPC_CAPTURE || opc == OPC_SOLVE))
      return ERR_BUSY;
    if (opc == OPC_SOLVE && (ref_n == 0 || ref_m == 0)) return ERR_NO_DIM;
    if (opc == OPC_SOLVE && ref_winlen == 0) return ERR_NO_WINDOW;
    return ERR_NONE;
  endfunction

  function automatic logic [15:0] read_data(logic [CMD_W-1:0] word);
    int index;
    index = int'(word[20:16]);
    case (word[26:24])
      RD_A: return 16'(ref_a[index]);
      RD_B: return 16'(ref_b[index]);
      RD_C: return 16'(ref_c[index]);
      RD_D: return 16'(ref_d[index]);
      RD_SAMPLE: return {8'(win_u[index]), 8'(win_y[index])};
      default: return {3'b000, 5'(ref_n), 4'(ref_m), 4'(ref_l)};
    endcase
  endfunction

  // One command taken in this cycle, against the registers as they were in it.
  function automatic void model_command(logic [CMD_W-1:0] word, bit was_busy);
    logic [OPC_W-1:0] opc;
    logic [ERR_W-1:0] reason;
    int row;
    opc = word[31:28];
    row = int'(word[20:16]);
    reason = reason_of(word, was_busy);
    last_reason = reason;
    n_taken++;
    n_opcode[opc]++;
    if (reason != ERR_NONE) begin
      n_reason[reason]++;
      ref_rep_valid = 1'b1;
      ref_rep_data  = make_error(reason, opc);
      if (ref_errors < ERROR_SATURATE) ref_errors++;
    end else begin
      case (opc)
        OPC_CLEAR: begin
          for (int r = 0; r < N; r++) begin
            ref_a[r] = '0;
            ref_b[r] = '0;
          end
          for (int i = 0; i < M; i++) begin
            ref_c[i] = '0;
            ref_d[i] = '0;
          end
          ref_n = 0;
          ref_m = 0;
          ref_l = 0;
        end
        OPC_SET_DIM: begin
          ref_n = int'(word[20:16]);
          ref_m = int'(word[11:8]);
          ref_l = int'(word[3:0]);
        end
        OPC_WR_A:  ref_a[row] = word[N-1:0];
        OPC_WR_B:  ref_b[row] = word[L-1:0];
        OPC_WR_C:  ref_c[row] = word[N-1:0];
        OPC_WR_D:  ref_d[row] = word[L-1:0];
        OPC_CAPTURE: begin
          ref_winlen = 0;
          ref_op = OP_CAPTURE;
          ref_cap_start = 1'b1;
          ref_cap_len = int'(word[5:0]);
        end
        OPC_SOLVE: begin
          ref_op = OP_SOLVE;
          ref_solve_start = 1'b1;
        end
        OPC_READ: begin
          logic [2:0] target;
          target = word[26:24];
          n_read_target[target]++;
          ref_rep_valid = 1'b1;
          ref_rep_data  = make_read(target, target == RD_DIM ? 5'd0 : word[20:16], read_data(word));
        end
        OPC_STATUS: begin
          ref_rep_valid = 1'b1;
          ref_rep_data  = make_status(ref_op, LEN_W'(ref_winlen), 8'(ref_errors));
        end
        OPC_ABORT: ref_abort = 1'b1;
        default:   ;
      endcase
    end
    last_reply = ref_rep_valid ? ref_rep_data : 'x;
  endfunction

  // ---------------------------------------------------------------- stand-in units
  // ls_capture: ends a capture after a random time (CAPTURED or TIMEOUT), or in the cycle after
  // an ABORT strobe; ls_report: op_done some cycles after the capture's end or during a solve.
  int cap_end_min;
  int cap_end_max;
  int solve_end_min;
  int solve_end_max;
  int done_lag_max;
  int timeout_pct;
  int rep_ready_pct;
  bit cap_running;
  int cap_done_at;
  logic [ST_W-1:0] cap_status_next;
  int cap_len_seen;
  int cap_taken_next;
  bit solve_running;
  int op_done_at;
  bit ended;  // the operation has ended in its unit; op_done pending
  bit fields_held;  // cap fields hold their done values

  function automatic void units_reset();
    cap_running = 1'b0;
    solve_running = 1'b0;
    cap_done_at = -1;
    op_done_at = -1;
    ended = 1'b0;
    fields_held = 1'b0;
  endfunction

  // Called at every rising edge, after the checks, with the strobes of the cycle just ended.
  function automatic void units_step(int now);
    if (ctl.cap_start) begin
      cap_running  = 1'b1;
      cap_len_seen = int'(ctl.cap_len);
      fields_held  = 1'b0;
      cap_done_at  = now + rnd(cap_end_min, cap_end_max);
      if (chance(timeout_pct)) begin
        cap_status_next = ST_TIMEOUT;
        cap_taken_next  = rnd(0, cap_len_seen - 1);
      end else begin
        cap_status_next = ST_CAPTURED;
        cap_taken_next  = cap_len_seen;
      end
      for (int t = 0; t < T_MAX; t++) begin
        win_u[t] = L'($urandom);
        win_y[t] = M'($urandom);
      end
    end
    if (ctl.solve_start) begin
      solve_running = 1'b1;
      op_done_at = now + rnd(solve_end_min, solve_end_max);
    end
    if (ctl.op_abort) begin
      // The strobe ends a capture still running in its cycle (its last cycle included).
      if (cap_running && now < cap_done_at) begin
        cap_done_at = now + 1;
        cap_status_next = ST_ABORTED;
        cap_taken_next = rnd(0, cap_len_seen - 1);
      end
      // ABORT of a solve: done in the next cycle, its group taken some cycles later; a solve
      // whose group is already on its way is not changed.
      if (solve_running && op_done_at > now + 8) op_done_at = now + rnd(5, 5 + done_lag_max);
    end
    if (cap_running && now == cap_done_at) begin
      cap_running = 1'b0;
      fields_held = 1'b1;
      op_done_at = now + rnd(1, 1 + done_lag_max);
      ended = 1'b1;
    end
    if (now == op_done_at) begin
      solve_running = 1'b0;
      ended = 1'b0;
      op_done_at = -1;
    end
  endfunction

  // Inputs of the cycle that begins at this falling edge.
  always @(negedge clk) begin : units_drive
    int now;
    now = tb_unit_pkg::cycle_now;
    cap.done = rst_n && cap_running && now == cap_done_at;
    if (cap.done || fields_held) begin
      if (cap.done) begin
        cap.status = cap_status_next;
        cap.length = LEN_W'(cap_len_seen);
        cap.taken  = LEN_W'(cap_taken_next);
      end
    end else begin
      // Before a capture's end its fields are not defined: the unit must not use them.
      cap.status = ST_W'($urandom);
      cap.length = LEN_W'($urandom);
      cap.taken  = LEN_W'($urandom);
    end
    ctl.op_done = rst_n && now == op_done_at;
    rep.ready   = chance(rep_ready_pct);
  end

  // ---------------------------------------------------------------- monitor
  bit   cmd_take_seen;
  logic rst_prev;
  always @(posedge clk) begin : monitor
    int now;
    bit was_busy;
    now = tb_unit_pkg::cycle_now;
    if (!rst_n) begin
      if (model_on && rst_prev) begin
        if (ref_rep_valid) n_reset_phase[0]++;
        if (ref_op == OP_CAPTURE) n_reset_phase[1]++;
        if (ref_op == OP_SOLVE) n_reset_phase[2]++;
      end
      model_reset();
      units_reset();
      cmd_take_seen = 1'b0;
      model_on = 1'b1;
    end else if (model_on) begin
      check_outputs();
      was_busy = ref_op != OP_IDLE;
      ref_cap_start = 1'b0;
      ref_solve_start = 1'b0;
      ref_abort = 1'b0;
      if (rep.valid && rep.ready) begin
        ref_rep_valid = 1'b0;
        n_replies++;
      end
      cmd_take_seen = cmd_valid && cmd_ready;
      if (cmd_take_seen) begin
        if (cmd_data[31:28] == OPC_ABORT) begin
          if (!was_busy) n_abort_phase[0]++;
          else if (ctl.op_done) n_abort_phase[4]++;
          else if (ref_op == OP_CAPTURE && cap_running) n_abort_phase[1]++;
          else if (ref_op == OP_CAPTURE) n_abort_phase[2]++;
          else n_abort_phase[3]++;
        end
        if (cmd_data[31:28] == OPC_READ && cmd_data[26:24] == RD_SAMPLE &&
            int'(cmd_data[20:16]) < ref_winlen)
          void'(check_eq(
              64'(win.rd_index),
              64'(cmd_data[20:16]),
              "READ SAMPLE: window read index in the cycle taken"
          ));
        model_command(cmd_data, was_busy);
      end
      // The end of an operation and the window length take effect at the end of this cycle: a
      // command taken in it still sees the operation running and the old length.
      if (ctl.op_done) ref_op = OP_IDLE;
      if (cap.done && cap.status == ST_CAPTURED) ref_winlen = int'(cap.length);
      if (ref_cap_start) ref_cap_len_known = 1'b1;
      units_step(now);
    end
    rst_prev = rst_n;
  end

  task automatic check_outputs();
    void'(check_known(
        {
          cmd_ready, busy, rep.valid, ctl.cap_start, ctl.solve_start, ctl.op_abort
        },
        "cmd_ready, busy, rep.valid or a strobe"
    ));
    void'(check_eq(64'(cmd_ready), 64'(!ref_rep_valid), "cmd_ready"));
    void'(check_eq(64'(busy), 64'(ref_op != OP_IDLE), "busy"));
    void'(check_eq(64'(rep.valid), 64'(ref_rep_valid), "rep.valid"));
    if (ref_rep_valid) void'(check_eq(64'(rep.data), 64'(ref_rep_data), "rep.data"));
    void'(check_eq(64'(ctl.cap_start), 64'(ref_cap_start), "cap_start"));
    void'(check_eq(64'(ctl.solve_start), 64'(ref_solve_start), "solve_start"));
    void'(check_eq(64'(ctl.op_abort), 64'(ref_abort), "op_abort"));
    if (ref_cap_start || ref_cap_len_known)
      void'(check_eq(64'(ctl.cap_len), 64'(ref_cap_len), "cap_len"));
    for (int r = 0; r < N; r++) begin
      void'(check_eq(64'(cfg.a_rows[r]), 64'(ref_a[r]), $sformatf("cfg A row %0d", r)));
      void'(check_eq(64'(cfg.b_rows[r]), 64'(ref_b[r]), $sformatf("cfg B row %0d", r)));
    end
    for (int i = 0; i < M; i++) begin
      void'(check_eq(64'(cfg.c_rows[i]), 64'(ref_c[i]), $sformatf("cfg C row %0d", i)));
      void'(check_eq(64'(cfg.d_rows[i]), 64'(ref_d[i]), $sformatf("cfg D row %0d", i)));
    end
    void'(check_eq(64'(cfg.dim_n), 64'(ref_n), "cfg dim_n"));
    void'(check_eq(64'(cfg.dim_m), 64'(ref_m), "cfg dim_m"));
    void'(check_eq(64'(cfg.dim_l), 64'(ref_l), "cfg dim_l"));
    void'(check_eq(64'(cfg.win_len), 64'(ref_winlen), "cfg win_len"));
  endtask

  // ---------------------------------------------------------------- host
  int cmd_gap_pct;
  int junk_pct;
  int reset_permille;

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      cmd_valid = 1'b0;
      cmd_data  = $urandom;
    end
  endtask

  // rst_n low for cycles cycles from the next falling edge; the command in flight stays valid.
  task automatic pulse_reset(int cycles);
    @(negedge clk);
    cr.rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    cr.rst_n = 1'b1;
    n_resets++;
  endtask

  // Reset in operation: rst_n low for 1 to 3 cycles, reset_permille per cycle.
  bit inject_on;
  int inject_left;
  always @(negedge clk) begin : reset_inject
    if (inject_on) begin
      if (inject_left > 0) begin
        cr.rst_n = 1'b0;
        inject_left--;
      end else begin
        cr.rst_n = 1'b1;
        if (reset_permille > 0 && rnd(0, 999) < reset_permille) begin
          inject_left = rnd(1, 3);
          n_resets++;
        end
      end
    end
  end

  task automatic stop_resets();
    reset_permille = 0;
    while (inject_left > 0 || !rst_n) idle(1);
    inject_on = 1'b0;
  endtask

  // Offers word until it is taken; returns in the cycle after the one that took it, with the
  // model updated. A reset may hit while the word waits: the word stays valid through it.
  task automatic send(logic [CMD_W-1:0] word);
    if (cmd_gap_pct > 0) while (chance(cmd_gap_pct)) idle(1);
    @(negedge clk);
    cmd_valid = 1'b1;
    cmd_data  = word;
    do begin
      @(posedge clk);
      #1;
    end while (!cmd_take_seen);
    @(negedge clk);
    cmd_valid = 1'b0;
    cmd_data  = $urandom;
  endtask

  // Sends word, which the spec rejects with reason (ERR_NONE: accepted).
  task automatic send_expect(logic [CMD_W-1:0] word, logic [ERR_W-1:0] reason, string what);
    send(word);
    void'(check_eq(64'(last_reason), 64'(reason), $sformatf("reason of %s (%08h)", what, word)));
  endtask

  // Waits until no operation runs and no reply waits.
  task automatic settle();
    int guard;
    guard = 0;
    do begin
      idle(1);
      guard++;
      if (guard > 100_000) fatal_error("settle: the unit never went idle");
    end while (ref_op != OP_IDLE || ref_rep_valid || cap_running || solve_running);
    idle(2);
  endtask

  function automatic logic [CMD_W-1:0] w_set_dim(int n, int m, int l);
    return {OPC_SET_DIM, 7'd0, 5'(n), 4'd0, 4'(m), 4'd0, 4'(l)};
  endfunction

  function automatic logic [CMD_W-1:0] w_write(logic [OPC_W-1:0] opc, int row, int mask);
    return {opc, 7'd0, 5'(row), 16'(mask)};
  endfunction

  function automatic logic [CMD_W-1:0] w_capture(int length);
    return {OPC_CAPTURE, 22'd0, 6'(length)};
  endfunction

  function automatic logic [CMD_W-1:0] w_read(logic [2:0] target, int index);
    return {OPC_READ, 1'b0, target, 3'd0, 5'(index), 16'd0};
  endfunction

  function automatic logic [CMD_W-1:0] w_op(logic [OPC_W-1:0] opc);
    return {opc, 28'd0};
  endfunction

  // Reserved bits set at random (junk_pct): the unit must ignore them.
  function automatic logic [CMD_W-1:0] with_junk(logic [CMD_W-1:0] word);
    logic [CMD_W-1:0] reserved;
    if (!chance(junk_pct)) return word;
    case (word[31:28])
      OPC_NOP, OPC_CLEAR, OPC_SOLVE, OPC_STATUS, OPC_ABORT: reserved = 32'h0FFF_FFFF;
      OPC_SET_DIM: reserved = 32'h0FE0_F0F0;
      OPC_WR_A, OPC_WR_C: reserved = 32'h0FE0_0000;
      OPC_WR_B, OPC_WR_D: reserved = 32'h0FE0_FF00;
      OPC_CAPTURE: reserved = 32'h0FFF_FFC0;
      OPC_READ: reserved = 32'h08E0_FFFF;
      default: reserved = 32'h0;
    endcase
    return word | ($urandom & reserved);
  endfunction

  // A random legal or illegal command, weighted towards what moves the state.
  function automatic logic [CMD_W-1:0] random_command();
    int pick;
    int row;
    pick = rnd(0, 99);
    if (pick < 4) return {4'(rnd(12, 15)), 28'($urandom)};
    if (pick < 8) return w_op(OPC_NOP);
    if (pick < 10) return w_op(OPC_CLEAR);
    if (pick < 16) return w_set_dim(rnd(0, N + 1), rnd(0, M + 1), rnd(0, L + 1));
    if (pick < 36) begin
      logic [OPC_W-1:0] opc;
      opc = 4'(rnd(3, 6));
      row = (opc == OPC_WR_A || opc == OPC_WR_B) ? rnd(0, N) : rnd(0, M);
      if (chance(90)) row = row % ((opc == OPC_WR_A || opc == OPC_WR_B) ? N : M);
      if (opc == OPC_WR_A || opc == OPC_WR_C)
        return w_write(opc, row, chance(90) ? int'(N'($urandom)) : int'(16'($urandom)));
      return w_write(opc, row, chance(90) ? int'(L'($urandom)) : int'(8'($urandom)));
    end
    if (pick < 46) return w_capture(chance(90) ? rnd(1, T_MAX) : rnd(0, 63));
    if (pick < 58) return w_op(OPC_SOLVE);
    if (pick < 78) begin
      logic [2:0] target;
      target = chance(95) ? 3'(rnd(0, 5)) : 3'(rnd(6, 7));
      if (target == RD_SAMPLE) row = chance(85) ? rnd(0, T_MAX - 1) : rnd(0, 31);
      else row = chance(90) ? rnd(0, N - 1) : rnd(0, 31);
      return w_read(target, row);
    end
    if (pick < 88) return w_op(OPC_STATUS);
    return w_op(OPC_ABORT);
  endfunction

  // ---------------------------------------------------------------- tests
  // Every command, every matrix row, every READ target; CAPTURE, SOLVE and ABORT once each.
  task automatic test_commands();
    int length;
    timeout_pct = 0;
    send_expect(w_op(OPC_NOP), ERR_NONE, "NOP");
    send_expect(w_read(RD_DIM, 0), ERR_NONE, "READ DIM after reset");
    send_expect(w_set_dim(N, M, L), ERR_NONE, "SET_DIM at the parameters");
    send_expect(w_read(RD_DIM, 7), ERR_NONE, "READ DIM");
    for (int r = 0; r < N; r++) begin
      send_expect(w_write(OPC_WR_A, r, int'(N'($urandom))), ERR_NONE, "WR_A");
      send_expect(w_write(OPC_WR_B, r, int'(L'($urandom))), ERR_NONE, "WR_B");
    end
    for (int i = 0; i < M; i++) begin
      send_expect(w_write(OPC_WR_C, i, int'(N'($urandom))), ERR_NONE, "WR_C");
      send_expect(w_write(OPC_WR_D, i, int'(L'($urandom))), ERR_NONE, "WR_D");
    end
    send_expect(w_op(OPC_STATUS), ERR_NONE, "STATUS idle");
    read_everything();
    length = rnd(1, T_MAX);
    send_expect(w_capture(length), ERR_NONE, "CAPTURE");
    send_expect(w_op(OPC_STATUS), ERR_NONE, "STATUS in a capture");
    settle();
    send_expect(w_op(OPC_STATUS), ERR_NONE, "STATUS after the capture");
    read_everything();
    if (ref_winlen > 0) begin
      send_expect(w_op(OPC_SOLVE), ERR_NONE, "SOLVE");
      send_expect(w_op(OPC_STATUS), ERR_NONE, "STATUS in a solve");
      settle();
    end
    send_expect(w_op(OPC_ABORT), ERR_NONE, "ABORT idle");
    send_expect(w_op(OPC_CLEAR), ERR_NONE, "CLEAR");
    read_everything();
    send_expect(w_op(OPC_STATUS), ERR_NONE, "STATUS after CLEAR");
  endtask

  // READ of every row of every matrix, every sample of the window and the dimensions.
  task automatic read_everything();
    for (int r = 0; r < N; r++) begin
      send(w_read(RD_A, r));
      send(w_read(RD_B, r));
    end
    for (int i = 0; i < M; i++) begin
      send(w_read(RD_C, i));
      send(w_read(RD_D, i));
    end
    for (int t = 0; t < ref_winlen; t++) send_expect(w_read(RD_SAMPLE, t), ERR_NONE, "READ SAMPLE");
    // The 5-bit index field cannot name sample 32, so a window of 32 has no index beyond it.
    if (ref_winlen < 32)
      send_expect(w_read(RD_SAMPLE, ref_winlen), ERR_RANGE, "READ SAMPLE at the window length");
    send(w_read(RD_DIM, rnd(0, 31)));
  endtask

  // Matrix rows read back as written whatever the dimensions; every sample of a full window.
  task automatic test_read_all();
    cap_end_min = T_MAX + 2;
    cap_end_max = T_MAX + 2;
    timeout_pct = 0;
    for (int pass = 0; pass < 3; pass++) begin
      send(w_set_dim(rnd(0, N), rnd(0, M), rnd(0, L)));
      for (int r = 0; r < N; r++) begin
        send(w_write(OPC_WR_A, r, int'(N'($urandom))));
        send(w_write(OPC_WR_B, r, int'(L'($urandom))));
      end
      for (int i = 0; i < M; i++) begin
        send(w_write(OPC_WR_C, i, int'(N'($urandom))));
        send(w_write(OPC_WR_D, i, int'(L'($urandom))));
      end
      send(w_capture(pass == 0 ? T_MAX : (pass == 1 ? 1 : rnd(1, T_MAX))));
      settle();
      read_everything();
    end
  endtask

  // Every ERROR reason of the code table, and the order of the checks where two apply.
  task automatic test_errors();
    // UNKNOWN_OP: every unknown opcode, idle and busy, before any other check.
    for (int opc = 12; opc < 16; opc++)
      send_expect({4'(opc), 28'($urandom)}, ERR_UNKNOWN_OP, "unknown opcode");
    // RANGE, field by field, with the largest legal value accepted.
    send_expect(w_set_dim(N + 1, M, L), ERR_RANGE, "SET_DIM n = N+1");
    send_expect(w_set_dim(N, M + 1, L), ERR_RANGE, "SET_DIM m = M+1");
    send_expect(w_set_dim(N, M, L + 1), ERR_RANGE, "SET_DIM l = L+1");
    send_expect(w_set_dim(31, 15, 15), ERR_RANGE, "SET_DIM at the field maxima");
    send_expect(w_set_dim(N, M, L), ERR_NONE, "SET_DIM N M L");
    send_expect(w_set_dim(0, 0, 0), ERR_NONE, "SET_DIM 0 0 0");
    send_expect(w_write(OPC_WR_A, N, 1), ERR_RANGE, "WR_A row N");
    send_expect(w_write(OPC_WR_A, 31, 1), ERR_RANGE, "WR_A row 31");
    send_expect(w_write(OPC_WR_A, N - 1, (1 << N) - 1), ERR_NONE, "WR_A last row, all N bits");
    if (N < 16) send_expect(w_write(OPC_WR_A, 0, 1 << N), ERR_RANGE, "WR_A mask bit N");
    send_expect(w_write(OPC_WR_B, N, 1), ERR_RANGE, "WR_B row N");
    send_expect(w_write(OPC_WR_B, N - 1, (1 << L) - 1), ERR_NONE, "WR_B last row, all L bits");
    if (L < 8) send_expect(w_write(OPC_WR_B, 0, 1 << L), ERR_RANGE, "WR_B mask bit L");
    // Bits [15:8] of WR_B and WR_D are reserved, not part of the mask.
    send_expect(w_write(OPC_WR_B, 0, 16'hFF00), ERR_NONE, "WR_B reserved bits");
    send_expect(w_write(OPC_WR_C, M, 1), ERR_RANGE, "WR_C row M");
    send_expect(w_write(OPC_WR_C, M - 1, (1 << N) - 1), ERR_NONE, "WR_C last row, all N bits");
    if (N < 16) send_expect(w_write(OPC_WR_C, 0, 1 << N), ERR_RANGE, "WR_C mask bit N");
    send_expect(w_write(OPC_WR_D, M, 1), ERR_RANGE, "WR_D row M");
    send_expect(w_write(OPC_WR_D, M - 1, (1 << L) - 1), ERR_NONE, "WR_D last row, all L bits");
    if (L < 8) send_expect(w_write(OPC_WR_D, 0, 1 << L), ERR_RANGE, "WR_D mask bit L");
    send_expect(w_write(OPC_WR_D, 0, 16'hFF00), ERR_NONE, "WR_D reserved bits");
    send_expect(w_capture(0), ERR_RANGE, "CAPTURE 0");
    send_expect(w_capture(T_MAX + 1), ERR_RANGE, "CAPTURE T_MAX+1");
    send_expect(w_capture(63), ERR_RANGE, "CAPTURE 63");
    send_expect(w_read(3'd6, 0), ERR_RANGE, "READ target 6");
    send_expect(w_read(3'd7, 0), ERR_RANGE, "READ target 7");
    send_expect(w_read(RD_A, N), ERR_RANGE, "READ A row N");
    send_expect(w_read(RD_B, N), ERR_RANGE, "READ B row N");
    send_expect(w_read(RD_C, M), ERR_RANGE, "READ C row M");
    send_expect(w_read(RD_D, M), ERR_RANGE, "READ D row M");
    send_expect(w_read(RD_A, N - 1), ERR_NONE, "READ A row N-1");
    send_expect(w_read(RD_D, M - 1), ERR_NONE, "READ D row M-1");
    send_expect(w_read(RD_SAMPLE, 0), ERR_RANGE, "READ SAMPLE 0 with no window");
    send_expect(w_read(RD_DIM, 31), ERR_NONE, "READ DIM index 31");
    // NO_DIM before NO_WINDOW: n = 0, then m = 0, then both set with no window.
    send_expect(w_op(OPC_SOLVE), ERR_NO_DIM, "SOLVE n = m = 0, no window");
    send_expect(w_set_dim(0, M, L), ERR_NONE, "SET_DIM n = 0");
    send_expect(w_op(OPC_SOLVE), ERR_NO_DIM, "SOLVE n = 0, no window");
    send_expect(w_set_dim(N, 0, L), ERR_NONE, "SET_DIM m = 0");
    send_expect(w_op(OPC_SOLVE), ERR_NO_DIM, "SOLVE m = 0, no window");
    send_expect(w_set_dim(1, 1, 0), ERR_NONE, "SET_DIM 1 1 0");
    send_expect(w_op(OPC_SOLVE), ERR_NO_WINDOW, "SOLVE with no window");
    // BUSY during a capture: every configuration command; RANGE and UNKNOWN_OP come first.
    cap_end_min = 400;
    cap_end_max = 400;
    timeout_pct = 0;
    send_expect(w_capture(T_MAX), ERR_NONE, "CAPTURE T_MAX");
    busy_set("a capture");
    send_expect(w_read(RD_SAMPLE, 0), ERR_RANGE, "READ SAMPLE 0 in a capture (no window)");
    settle();
    // A complete window: NO_WINDOW gone; NO_DIM still before it with m = 0.
    send_expect(w_set_dim(N, 0, L), ERR_NONE, "SET_DIM m = 0");
    send_expect(w_op(OPC_SOLVE), ERR_NO_DIM, "SOLVE m = 0 with a window");
    send_expect(w_set_dim(N, M, L), ERR_NONE, "SET_DIM N M L");
    send_expect(w_read(RD_SAMPLE, T_MAX - 1), ERR_NONE, "READ SAMPLE T_MAX-1");
    if (T_MAX < 32) send_expect(w_read(RD_SAMPLE, T_MAX), ERR_RANGE, "READ SAMPLE T_MAX");
    solve_end_min = 400;
    solve_end_max = 400;
    send_expect(w_op(OPC_SOLVE), ERR_NONE, "SOLVE");
    busy_set("a solve");
    send_expect(w_read(RD_SAMPLE, T_MAX - 1), ERR_NONE, "READ SAMPLE in a solve");
    settle();
    // BUSY before NO_DIM: SOLVE while busy with m = 0 set before the capture.
    send_expect(w_set_dim(N, 0, L), ERR_NONE, "SET_DIM m = 0");
    send_expect(w_capture(1), ERR_NONE, "CAPTURE 1");
    send_expect(w_op(OPC_SOLVE), ERR_BUSY, "SOLVE busy with m = 0 and no window");
    settle();
    // The error count of STATUS, and its saturation at 255 (CLEAR keeps it).
    send(w_op(OPC_STATUS));
    for (int k = 0; k < 260; k++) send_expect({4'hF, 28'd0}, ERR_UNKNOWN_OP, "unknown opcode");
    send(w_op(OPC_STATUS));
    send(w_op(OPC_CLEAR));
    send(w_op(OPC_STATUS));
    void'(check_eq(64'(last_reply[7:0]), 64'(ERROR_SATURATE), "error count saturated"));
  endtask

  // Every configuration command while busy: BUSY, nothing written; RANGE and UNKNOWN_OP first.
  task automatic busy_set(string phase);
    send_expect(w_op(OPC_CLEAR), ERR_BUSY, {"CLEAR in ", phase});
    send_expect(w_set_dim(1, 1, 1), ERR_BUSY, {"SET_DIM in ", phase});
    send_expect(w_write(OPC_WR_A, 0, 1), ERR_BUSY, {"WR_A in ", phase});
    send_expect(w_write(OPC_WR_B, 0, 1), ERR_BUSY, {"WR_B in ", phase});
    send_expect(w_write(OPC_WR_C, 0, 1), ERR_BUSY, {"WR_C in ", phase});
    send_expect(w_write(OPC_WR_D, 0, 1), ERR_BUSY, {"WR_D in ", phase});
    send_expect(w_capture(1), ERR_BUSY, {"CAPTURE in ", phase});
    send_expect(w_op(OPC_SOLVE), ERR_BUSY, {"SOLVE in ", phase});
    send_expect(w_capture(0), ERR_RANGE, {"CAPTURE 0 in ", phase});
    send_expect(w_set_dim(N + 1, 0, 0), ERR_RANGE, {"SET_DIM n = N+1 in ", phase});
    send_expect(w_write(OPC_WR_C, M, 1), ERR_RANGE, {"WR_C row M in ", phase});
    send_expect({4'hC, 28'd0}, ERR_UNKNOWN_OP, {"opcode C in ", phase});
    send_expect(w_op(OPC_NOP), ERR_NONE, {"NOP in ", phase});
    send_expect(w_op(OPC_STATUS), ERR_NONE, {"STATUS in ", phase});
    send_expect(w_read(RD_DIM, 0), ERR_NONE, {"READ DIM in ", phase});
  endtask

  // ABORT in each phase: idle; in a capture right after the CAPTURE, in its middle, in its last
  // cycle, in the cycle its end strobe arrives, between its end and its last word, in the
  // op_done cycle; in a solve right after the SOLVE, in its middle and in its op_done cycle.
  task automatic test_abort();
    cmd_gap_pct = 0;
    timeout_pct = 0;
    send(w_set_dim(N, M, L));
    for (int phase = 0; phase < 9; phase++) begin
      cap_end_min   = 30;
      cap_end_max   = 30;
      done_lag_max  = 6;
      solve_end_min = 30;
      solve_end_max = 30;
      send_expect(w_op(OPC_ABORT), ERR_NONE, "ABORT idle");
      if (phase < 6) begin
        send(w_capture(rnd(1, T_MAX)));
        idle(1);
        case (phase)
          0: ;
          1: idle(rnd(2, 20));
          2: wait_until(cap_done_at - 2);  // its strobe in the capture's last cycle
          3: wait_until(cap_done_at);  // taken with the end strobe
          4: wait_until(cap_done_at + 1);
          default: begin
            wait_until(cap_done_at + 1);
            wait_until(op_done_at);
          end
        endcase
        send_expect(w_op(OPC_ABORT), ERR_NONE, "ABORT in a capture");
        send_expect(w_op(OPC_ABORT), ERR_NONE, "second ABORT");
        settle();
        // An aborted capture leaves no window (NO_WINDOW); a completed one is kept. ABORTs
        // taken from the capture's end strobe on find it ended.
        send_expect(w_op(OPC_SOLVE), phase <= 2 ? ERR_NO_WINDOW : ERR_NONE, $sformatf(
                    "SOLVE after ABORT in capture phase %0d", phase));
        settle();
      end else begin
        if (ref_winlen == 0) begin
          send(w_capture(rnd(1, T_MAX)));
          settle();
        end
        send(w_op(OPC_SOLVE));
        idle(1);
        case (phase)
          6: ;
          7: idle(rnd(2, 20));
          default: wait_until(op_done_at);
        endcase
        send_expect(w_op(OPC_ABORT), ERR_NONE, "ABORT in a solve");
        settle();
        send_expect(w_op(OPC_SOLVE), ERR_NONE, "SOLVE again: the window is kept");
        settle();
      end
    end
    for (int k = 0; k < 5; k++)
      if (n_abort_phase[k] == 0) error($sformatf("no ABORT in phase %0d", k));
  endtask

  // Idles so that the next send (no gaps) offers its word in cycle target.
  task automatic wait_until(int target);
    while (tb_unit_pkg::cycle_now + 1 < target) idle(1);
  endtask

  // Random commands; the stand-ins' timing and the reply back-pressure come from plusargs.
  task automatic test_random(int count);
    for (int k = 0; k < count; k++) send(with_junk(random_command()));
  endtask

  // ---------------------------------------------------------------- main
  string name;
  int count;
  int min_checks;
  initial begin
    cmd_valid = 1'b0;
    cmd_data  = '0;
    model_on  = 1'b0;
    units_reset();
    if (!$value$plusargs("test=%s", name)) name = "random";
    if (!$value$plusargs("count=%d", count)) count = 3000;
    if (!$value$plusargs("cmd_gap_pct=%d", cmd_gap_pct)) cmd_gap_pct = 20;
    if (!$value$plusargs("rep_ready_pct=%d", rep_ready_pct)) rep_ready_pct = 100;
    if (!$value$plusargs("reset_permille=%d", reset_permille)) reset_permille = 0;
    if (!$value$plusargs("junk_pct=%d", junk_pct)) junk_pct = 0;
    if (!$value$plusargs("timeout_pct=%d", timeout_pct)) timeout_pct = 20;
    if (!$value$plusargs("cap_end_max=%d", cap_end_max)) cap_end_max = 40;
    cap_end_min   = 1;
    solve_end_min = 1;
    solve_end_max = cap_end_max;
    done_lag_max  = 8;
    test_start({"ls_cmd ", name});
    for (int t = 0; t < T_MAX; t++) begin
      win_u[t] = L'($urandom);
      win_y[t] = M'($urandom);
    end
    pulse_reset(3);
    inject_on = 1'b1;
    case (name)
      "commands": test_commands();
      "read_all": test_read_all();
      "errors": test_errors();
      "abort": test_abort();
      "random": test_random(count);
      default: fatal_error($sformatf("unknown test '%s'", name));
    endcase
    if (reset_permille > 0) begin
      stop_resets();
      for (int k = 0; k < 3; k++)
      if (n_reset_phase[k] == 0) error($sformatf("no reset in phase %0d", k));
    end
    inject_on = 1'b0;
    settle();
    $display(
        "%0d commands taken, %0d replies; reasons UNKNOWN_OP %0d RANGE %0d BUSY %0d NO_DIM %0d NO_WINDOW %0d; %0d resets (%0d with a reply waiting, %0d in a capture, %0d in a solve)",
        n_taken, n_replies, n_reason[1], n_reason[2], n_reason[3], n_reason[4], n_reason[5],
        n_resets, n_reset_phase[0], n_reset_phase[1], n_reset_phase[2]);
    if (name == "random") begin
      // A random run must have reached every command and every reason.
      for (int opc = 0; opc < 12; opc++)
      if (n_opcode[opc] == 0) error($sformatf("random: opcode %0d never taken", opc));
      for (int reason = 1; reason < 6; reason++)
      if (n_reason[reason] == 0) error($sformatf("random: reason %0d never given", reason));
    end
    min_checks = 1000;
    test_finish(min_checks);
  end
endmodule

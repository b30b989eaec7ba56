// tb_ls_report: unit bench of ls_report. Stand-ins for ls_elim (query results, the end of a
// solve), ls_capture (the end of a capture) and ls_cmd (reply words) drive its inputs; res
// takes words with random back-pressure. A reference model written from doc/lin_solve.rst
// ("Result words", "Command flow", "ls_report", "Timing") predicts res, op_done and the reply
// handshake in every cycle.
module tb_ls_report #(
    parameter int N = 8,
    parameter int M = 4,
    parameter int L = 2,
    parameter int T_MAX = 16
);
  import tb_unit_pkg::*;
  import lin_solve_pkg::*;

  localparam int WATCHDOG_CYC = 2_000_000;
  localparam int GROUP_WORDS = 5;

  // ---------------------------------------------------------------- clock, reset, unit
  tb_clk_rst_if #(.WATCHDOG_CYC(WATCHDOG_CYC)) cr ();
  logic clk;
  logic rst_n;
  assign clk   = cr.clk;
  assign rst_n = cr.rst_n;

  logic res_valid;
  logic res_ready;
  logic [CMD_W-1:0] res_data;

  ls_ctl_if ctl ();
  ls_cfg_if #(
      .N(N),
      .M(M),
      .L(L)
  ) cfg ();
  ls_cap_if cap ();
  ls_sol_if sol ();
  ls_word_if rep ();

  ls_report #(
      .N(N)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .res_valid(res_valid),
      .res_ready(res_ready),
      .res_data(res_data),
      .ctl(ctl.report),
      .cfg(cfg.report),
      .cap(cap.report),
      .sol(sol.report),
      .rep(rep.dst)
  );

  function automatic int rnd(int lo, int hi);
    return $urandom_range(hi, lo);
  endfunction

  function automatic bit chance(int percent);
    return rnd(0, 99) < percent;
  endfunction

  // ---------------------------------------------------------------- reference model
  typedef struct {
    logic [CMD_W-1:0] data;
    bit last;  // the operation's last word: op_done when it is taken
    bit op;  // an operation word (not a reply)
  } word_t;

  bit out_valid;
  word_t out_word;
  word_t pending[$];  // operation words waiting behind the output register
  logic [15:0] acc_init_mask;
  logic [15:0] acc_init_value;
  logic [15:0] acc_final_mask;
  logic [15:0] acc_final_value;
  bit model_on;
  bit rep_taken;  // the reply was taken at the last rising edge
  bit op_done_seen;  // op_done was high at the last rising edge
  int n_words;
  int n_replies;
  int n_groups[8];  // by HEADER status
  int n_captures[8];  // by CAPTURE status
  int n_stalls;  // cycles a word was held by res_ready low
  int n_reply_behind_op;  // cycles a reply waited for an operation word
  int n_resets;
  int n_reset_pending;  // resets with words waiting

  function automatic void model_reset();
    out_valid = 1'b0;
    pending.delete();
    acc_init_mask   = '0;
    acc_init_value  = '0;
    acc_final_mask  = '0;
    acc_final_value = '0;
  endfunction

  function automatic void push(logic [CMD_W-1:0] data, bit last);
    word_t word;
    word.data = data;
    word.last = last;
    word.op   = 1'b1;
    pending.push_back(word);
  endfunction

  // The group of a solve, from the fields at done and the query results collected.
  function automatic void push_group();
    logic [ST_W-1:0] status;
    logic [RANK_W-1:0] rank;
    logic [SAMPLE_W-1:0] bad_sample;
    logic [OUT_W-1:0] bad_output;
    bit zero_states;
    bad_sample = '0;
    bad_output = '0;
    rank = sol.rank;
    if (sol.aborted) status = ST_ABORTED;
    else if (sol.inconsistent) begin
      status = ST_INCONSISTENT;
      bad_sample = sol.bad_sample;
      bad_output = sol.bad_output;
    end else if (int'(sol.rank) == int'(cfg.dim_n)) status = ST_UNIQUE;
    else status = ST_PARTIAL;
    if (status == ST_ABORTED) rank = '0;
    zero_states = status == ST_ABORTED || status == ST_INCONSISTENT;
    n_groups[status]++;
    push(make_header(status, rank, cfg.win_len, bad_sample, bad_output), 1'b0);
    push(make_state(RT_INIT_MASK, zero_states ? '0 : acc_init_mask), 1'b0);
    push(make_state(RT_INIT_VALUE, zero_states ? '0 : acc_init_value), 1'b0);
    push(make_state(RT_FINAL_MASK, zero_states ? '0 : acc_final_mask), 1'b0);
    push(make_state(RT_FINAL_VALUE, zero_states ? '0 : acc_final_value), 1'b1);
  endfunction

  logic rst_prev;
  always @(posedge clk) begin : monitor
    bit free;
    bit op_avail;
    rep_taken = 1'b0;
    op_done_seen = 1'b0;
    if (!rst_n) begin
      if (model_on && rst_prev) begin
        n_resets++;
        if (out_valid || pending.size() > 0) n_reset_pending++;
      end
      model_reset();
      model_on = 1'b1;
    end else if (model_on) begin
      free = !out_valid || res_ready;
      op_avail = pending.size() > 0 || sol.done || cap.done;
      // res from the output register; op_done with the taking of an operation's last word.
      void'(check_known({res_valid, ctl.op_done}, "res_valid or op_done"));
      void'(check_eq(64'(res_valid), 64'(out_valid), "res_valid"));
      if (out_valid) void'(check_eq(64'(res_data), 64'(out_word.data), "res_data"));
      void'(check_eq(64'(ctl.op_done), 64'(out_valid && res_ready && out_word.last), "op_done"));
      // A reply is taken when the output register is free and no operation word waits.
      if (rep.valid) begin
        void'(check_known(64'(rep.ready), "rep.ready"));
        void'(check_eq(64'(rep.ready), 64'(free && !op_avail), "rep.ready"));
        if (!free || op_avail) n_reply_behind_op += op_avail;
      end
      if (out_valid && !res_ready) n_stalls++;
      if (out_valid && res_ready) n_words++;
      op_done_seen = ctl.op_done;
      // Inputs of this cycle: the last query result comes with done.
      if (sol.q_valid) begin
        if (!sol.q_final) begin
          acc_init_mask[sol.q_index]  = sol.q_known;
          acc_init_value[sol.q_index] = sol.q_known && sol.q_value;
        end else begin
          acc_final_mask[sol.q_index]  = sol.q_known;
          acc_final_value[sol.q_index] = sol.q_known && sol.q_value;
        end
      end
      if (sol.done) push_group();
      if (cap.done) begin
        n_captures[cap.status]++;
        push(make_capture(cap.status, cap.taken, cap.length), 1'b1);
      end
      if (free) begin
        if (pending.size() > 0) begin
          out_valid = 1'b1;
          out_word  = pending.pop_front();
        end else if (rep.valid) begin
          out_valid = 1'b1;
          out_word.data = rep.data;
          out_word.last = 1'b0;
          out_word.op = 1'b0;
          rep_taken = 1'b1;
          n_replies++;
        end else out_valid = 1'b0;
      end
      if (ctl.solve_start) begin
        acc_init_mask   = '0;
        acc_init_value  = '0;
        acc_final_mask  = '0;
        acc_final_value = '0;
      end
    end
    rst_prev = rst_n;
  end

  // ---------------------------------------------------------------- res and the reply source
  int res_ready_pct;
  int reply_pct;
  int reply_seq;
  always @(negedge clk) begin : res_sink
    res_ready = chance(res_ready_pct);
  end

  // ls_cmd: one reply at a time, held until taken; the next one at the earliest in the cycle
  // after the take (a new command is taken when cmd_ready is back, its reply valid after it).
  bit reply_gap;
  always @(negedge clk) begin : reply_source
    if (!rst_n) begin
      rep.valid = 1'b0;
      reply_gap = 1'b1;
    end else if (rep.valid && rep_taken) begin
      rep.valid = 1'b0;
      reply_gap = 1'b1;
    end else if (!rep.valid) begin
      if (!reply_gap && chance(reply_pct)) begin
        reply_seq++;
        rep.valid = 1'b1;
        rep.data  = {4'(rnd(RT_READ, RT_ERROR)), 12'(reply_seq), 16'($urandom)};
      end
      reply_gap = 1'b0;
    end
    if (!rep.valid) rep.data = $urandom;
  end

  // ---------------------------------------------------------------- operation driver
  // Inputs without meaning in a cycle carry junk: the unit must not use them then.
  task automatic sol_junk();
    sol.q_valid = 1'b0;
    sol.q_final = 1'($urandom);
    sol.q_index = INDEX_W'($urandom);
    sol.q_known = 1'($urandom);
    sol.q_value = 1'($urandom);
    sol.done = 1'b0;
  endtask

  task automatic held_junk();
    sol.aborted = 1'($urandom);
    sol.inconsistent = 1'($urandom);
    sol.bad_sample = SAMPLE_W'($urandom);
    sol.bad_output = OUT_W'($urandom);
  endtask

  task automatic cap_junk();
    cap.status = ST_W'($urandom);
    cap.taken  = LEN_W'($urandom);
    cap.length = LEN_W'($urandom);
  endtask

  int reset_permille;
  bit killed;  // a reset hit the operation in progress

  // One cycle from the falling edge; sometimes a reset instead (reset_permille).
  task automatic step();
    @(negedge clk);
    ctl.solve_start = 1'b0;
    ctl.op_abort = 1'b0;
    cap.done = 1'b0;
    sol_junk();
    if (reset_permille > 0 && rnd(0, 999) < reset_permille) begin
      cr.rst_n = 1'b0;
      repeat (rnd(1, 3)) @(negedge clk);
      cr.rst_n = 1'b1;
      killed   = 1'b1;
    end
  endtask

  // Levels that ls_cmd holds constant while an operation runs.
  task automatic new_config();
    cfg.dim_n   = DIM_N_W'(rnd(1, N));
    cfg.win_len = LEN_W'(rnd(1, T_MAX));
  endtask

  // Waits for op_done of the operation whose end was given (res may stall it for long).
  task automatic wait_done();
    int guard;
    guard = 0;
    while (!killed) begin
      step();
      if (op_done_seen) break;
      guard++;
      if (guard > 10_000) fatal_error("bench: no op_done");
    end
    // busy low in the cycle after op_done; a new operation's strobe one cycle later at least.
    repeat (rnd(1, 4)) step();
    if (chance(50)) new_config();
  endtask

  typedef enum int {
    K_UNIQUE,
    K_PARTIAL,
    K_INCONSISTENT,
    K_ABORT_EQ,
    K_ABORT_QUERY,
    K_ABORT_LAST
  } solve_kind_t;

  // A solve as ls_elim ends it: EQ rows (live rank), then 2n query results back to back, done
  // with the last; INCONSISTENT freezes (no query result); ABORT ends it early, rank 0.
  task automatic run_solve(solve_kind_t kind, bit hold_res = 1'b0);
    int n;
    int rank;
    int eq_cycles;
    int stop_at;  // query results given before an ABORT
    logic [15:0] init_known;
    logic [15:0] final_known;
    killed = 1'b0;
    n = int'(cfg.dim_n);
    step();
    ctl.solve_start = 1'b1;
    held_junk();
    step();
    sol.rank = '0;
    eq_cycles = rnd(1, 2 + int'(cfg.win_len) * M);
    rank = (kind == K_UNIQUE) ? n : rnd(0, n - 1);
    if (kind == K_INCONSISTENT || kind >= K_ABORT_EQ) rank = rnd(0, n);
    for (int k = 0; k < eq_cycles && !killed; k++) begin
      if (int'(sol.rank) < rank && chance(40)) sol.rank = sol.rank + 1'b1;
      step();
    end
    if (killed) return;
    sol.rank = RANK_W'(rank);
    if (kind == K_INCONSISTENT) begin
      // Frozen: no query results; done after the last row with the tag of the bad equation.
      repeat (2 * n) begin
        step();
        if (killed) return;
      end
      sol.done = 1'b1;
      sol.aborted = 1'b0;
      sol.inconsistent = 1'b1;
      sol.bad_sample = SAMPLE_W'(rnd(0, int'(cfg.win_len) - 1));
      sol.bad_output = OUT_W'(rnd(0, M - 1));
      step();
      if (hold_res) ctl.op_abort = 1'b1;  // an ABORT after the end: nothing to end
      wait_done();
      return;
    end
    if (kind == K_ABORT_EQ) begin
      ctl.op_abort = 1'b1;
      step();
      finish_abort();
      return;
    end
    // UNIQUE: every bit of s(0) known, and of s(T); PARTIAL: some of s(0) missing.
    init_known = (kind == K_UNIQUE) ? 16'((32'd1 << n) - 1) : 16'($urandom);
    if (kind == K_PARTIAL || kind >= K_ABORT_EQ) begin
      init_known[rnd(0, n-1)] = 1'b0;
      if (rank == n) rank = n - 1;
      sol.rank = RANK_W'(rank);
    end
    final_known = (kind == K_UNIQUE) ? 16'((32'd1 << n) - 1) : 16'($urandom);
    stop_at = (kind == K_ABORT_QUERY) ? rnd(1, 2 * n - 1) : 2 * n;
    for (int q = 0; q < 2 * n && !killed; q++) begin
      bit final_query;
      int j;
      final_query = q >= n;
      j = final_query ? q - n : q;
      if (kind == K_ABORT_QUERY && q == stop_at) begin
        ctl.op_abort = 1'b1;
        step();
        finish_abort();
        return;
      end
      if (kind == K_ABORT_LAST && q == 2 * n - 1) begin
        // ABORT in the last row's cycle: that row gives no result, done says aborted.
        ctl.op_abort = 1'b1;
        step();
        finish_abort();
        return;
      end
      sol.q_valid = 1'b1;
      sol.q_final = final_query;
      sol.q_index = INDEX_W'(j);
      sol.q_known = final_query ? final_known[j] : init_known[j];
      sol.q_value = sol.q_known && 1'($urandom);
      if (q == 2 * n - 1) begin
        sol.done = 1'b1;
        sol.aborted = 1'b0;
        sol.inconsistent = 1'b0;
        sol.bad_sample = '0;
        sol.bad_output = '0;
      end
      step();
    end
    if (killed) return;
    wait_done();
  endtask

  // The cycle after the ABORT strobe: done, aborted, rank and the tag 0.
  task automatic finish_abort();
    if (killed) return;
    sol.done = 1'b1;
    sol.aborted = 1'b1;
    sol.inconsistent = 1'b0;
    sol.rank = '0;
    sol.bad_sample = '0;
    sol.bad_output = '0;
    step();
    wait_done();
  endtask

  // A capture as ls_capture ends it: done with its fields, held until the next capture.
  task automatic run_capture(logic [ST_W-1:0] status);
    int length;
    int taken;
    killed = 1'b0;
    length = rnd(1, T_MAX);
    taken  = (status == ST_CAPTURED) ? length : rnd(0, length - 1);
    cap_junk();
    repeat (rnd(
        1, 2 * T_MAX
    )) begin
      step();
      if (killed) return;
    end
    cap.done   = 1'b1;
    cap.status = status;
    cap.taken  = LEN_W'(taken);
    cap.length = LEN_W'(length);
    step();
    wait_done();
  endtask

  task automatic random_op();
    int pick;
    pick = rnd(0, 99);
    if (pick < 10) run_capture(ST_CAPTURED);
    else if (pick < 15) run_capture(ST_TIMEOUT);
    else if (pick < 20) run_capture(ST_ABORTED);
    else if (pick < 40) run_solve(K_UNIQUE);
    else if (pick < 60) run_solve(K_PARTIAL);
    else if (pick < 75) run_solve(K_INCONSISTENT);
    else if (pick < 85) run_solve(K_ABORT_EQ);
    else if (pick < 95) run_solve(K_ABORT_QUERY);
    else run_solve(K_ABORT_LAST);
  endtask

  // ---------------------------------------------------------------- tests
  // Every result group and CAPTURE word with res always ready: their word order and latency.
  task automatic test_groups();
    for (int pass = 0; pass < 4; pass++) begin
      for (int k = 0; k < 6; k++) run_solve(solve_kind_t'(k));
      run_capture(ST_CAPTURED);
      run_capture(ST_TIMEOUT);
      run_capture(ST_ABORTED);
      cfg.dim_n   = DIM_N_W'(pass == 0 ? 1 : (pass == 1 ? N : rnd(1, N)));
      cfg.win_len = LEN_W'(pass == 0 ? 1 : (pass == 1 ? T_MAX : rnd(1, T_MAX)));
    end
  endtask

  // ABORT while a word waits: res stalled with a reply or a group word in the output register
  // when an ABORTED end (or an ABORT strobe with nothing left to end) arrives.
  task automatic test_abort_wait(int count);
    for (int k = 0; k < count; k++) begin
      res_ready_pct = 0;
      reply_pct = 100;
      repeat (6) step();  // one reply sits in the output register, a second one waits
      reply_pct = 0;
      case (k % 4)
        0: run_solve_stalled(K_ABORT_QUERY);
        1: run_solve_stalled(K_ABORT_EQ);
        2: run_capture_stalled(ST_ABORTED);
        default: run_solve_stalled(K_INCONSISTENT);
      endcase
      reply_pct = 30;
    end
  endtask

  // The operation runs and ends with res stalled; res opens some cycles after the end.
  task automatic run_solve_stalled(solve_kind_t kind);
    fork
      run_solve(kind, 1'b1);
      open_res_later();
    join
  endtask

  task automatic run_capture_stalled(logic [ST_W-1:0] status);
    fork
      run_capture(status);
      open_res_later();
    join
  endtask

  // Opens res a few cycles after the operation's end arrived, first with gaps.
  task automatic open_res_later();
    int guard;
    guard = 0;
    while (pending.size() == 0 && guard < 10_000) begin
      @(posedge clk);
      guard++;
    end
    repeat (rnd(1, 6)) @(posedge clk);
    res_ready_pct = 50;
    repeat (rnd(2, 8)) @(posedge clk);
    res_ready_pct = 100;
  endtask

  task automatic test_random(int count);
    for (int k = 0; k < count; k++) begin
      random_op();
      if (chance(20)) new_config();
      repeat (rnd(0, 3)) step();
    end
  endtask

  // ---------------------------------------------------------------- main
  string name;
  int count;
  bit with_resets;
  initial begin
    model_on = 1'b0;
    res_ready = 1'b0;
    rep.valid = 1'b0;
    rep.data = '0;
    reply_seq = 0;
    reply_gap = 1'b1;
    ctl.cap_start = 1'b0;
    ctl.cap_len = '0;
    ctl.solve_start = 1'b0;
    ctl.op_abort = 1'b0;
    cap.done = 1'b0;
    cap_junk();
    sol_junk();
    held_junk();
    sol.rank = '0;
    new_config();
    if (!$value$plusargs("test=%s", name)) name = "random";
    if (!$value$plusargs("count=%d", count)) count = 300;
    if (!$value$plusargs("res_ready_pct=%d", res_ready_pct)) res_ready_pct = 100;
    if (!$value$plusargs("reply_pct=%d", reply_pct)) reply_pct = 0;
    if (!$value$plusargs("reset_permille=%d", reset_permille)) reset_permille = 0;
    test_start({"ls_report ", name});
    cr.reset(3);
    killed = 1'b0;
    case (name)
      "groups": test_groups();
      "abort_wait": test_abort_wait(count);
      "random": test_random(count);
      default: fatal_error($sformatf("unknown test '%s'", name));
    endcase
    with_resets = reset_permille > 0;
    reset_permille = 0;
    reply_pct = 0;
    res_ready_pct = 100;
    while (out_valid || pending.size() > 0 || rep.valid) step();
    repeat (4) step();
    $display(
        "%0d words on res, %0d replies; groups UNIQUE %0d PARTIAL %0d INCONSISTENT %0d ABORTED %0d; CAPTURE words CAPTURED %0d TIMEOUT %0d ABORTED %0d",
        n_words, n_replies, n_groups[ST_UNIQUE], n_groups[ST_PARTIAL], n_groups[ST_INCONSISTENT],
        n_groups[ST_ABORTED], n_captures[ST_CAPTURED], n_captures[ST_TIMEOUT],
        n_captures[ST_ABORTED]);
    $display(
        "%0d stalled cycles, %0d cycles a reply waited behind an operation word, %0d resets (%0d with words waiting)",
        n_stalls, n_reply_behind_op, n_resets, n_reset_pending);
    for (int s = ST_UNIQUE; s <= ST_ABORTED; s++)
    if (n_groups[s] == 0 && name != "abort_wait" && !with_resets)
      error($sformatf("no group of status %0d", s));
    if (with_resets && n_reset_pending == 0) error("no reset with words waiting");
    if (name == "abort_wait" && (n_groups[ST_ABORTED] == 0 || n_captures[ST_ABORTED] == 0 ||
                                 n_reply_behind_op == 0))
      error("no ABORTED group or CAPTURE word behind a waiting word");
    test_finish(1000);
  end
endmodule

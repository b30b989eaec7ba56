// tb_ls_elim: unit bench of ls_elim. Plays row streams from the reference model's vector file
// (+vec=<file>) with random idle cycles between rows, checks every query result, the live rank,
// done and the held fields cycle by cycle (doc/lin_solve.rst, "ls_elim"), and can reset the unit
// in the middle of a solve.
module tb_ls_elim #(
    parameter int N = 8,
    parameter int M = 4,
    parameter int L = 2,
    parameter int T_MAX = 16
);
  import lin_solve_pkg::*;

  localparam longint DEFAULT_MAX_CYCLES = 2_000_000;

  logic   clk;
  logic   rst_n;
  longint cycle;
  initial clk = 1'b0;
  always #5 clk = ~clk;

  ls_ctl_if ctl ();
  ls_row_if #(.N(N)) row ();
  ls_sol_if sol ();

  ls_elim #(
      .N(N)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl.elim),
      .row  (row.elim),
      .sol  (sol.elim)
  );

  // ---------------------------------------------------------------- expectations per cycle
  typedef struct {
    bit q_final;
    int q_index;
    bit q_known;
    bit q_value;
  } query_t;

  typedef struct {
    bit aborted;
    bit inconsistent;
    int rank;
    int bad_sample;
    int bad_output;
  } done_t;

  query_t exp_query[longint];  // cycle -> the query result due in it
  done_t exp_done[longint];  // cycle -> the done due in it
  int exp_rank_at[longint];  // cycle -> rank from that cycle on
  int exp_rank;
  bit rank_known;  // a solve has started since reset: rank is defined
  done_t held;  // fields held from done until the next solve_start
  bit held_on;
  longint held_until;  // last cycle of the hold (the cycle of the next solve_start strobe)
  bit strobes_quiet;  // q_valid and done must be low unless expected (after reset)
  longint n_queries;
  longint n_dones;
  longint n_rank_checks;
  longint n_rows;

  // Every rising edge: the values of the cycle that just ended against what is due in it.
  bit trace;  // +trace: the unit's pins every cycle
  always @(posedge clk) begin : monitor
    cycle <= cycle + 1;
    if (trace)
      $display(
          "[%0d] rst_n=%0d start=%0d abort=%0d row v=%0d k=%0d %h|%0d t=%0d/%0d last=%0d sol q=%0d f=%0d j=%0d known=%0d val=%0d done=%0d ab=%0d inc=%0d rank=%0d bad=%0d/%0d",
          cycle,
          rst_n,
          ctl.solve_start,
          ctl.op_abort,
          row.valid,
          row.kind,
          row.coef,
          row.rhs,
          row.sample,
          row.index,
          row.last,
          sol.q_valid,
          sol.q_final,
          sol.q_index,
          sol.q_known,
          sol.q_value,
          sol.done,
          sol.aborted,
          sol.inconsistent,
          sol.rank,
          sol.bad_sample,
          sol.bad_output
      );
    if (rst_n && strobes_quiet) begin
      if ($isunknown(sol.q_valid) || $isunknown(sol.done))
        $fatal(1, "[%0d] X on q_valid or done", cycle);
      if (exp_query.exists(cycle)) begin
        query_t due;
        due = exp_query[cycle];
        if (!sol.q_valid) $fatal(1, "[%0d] query result due, q_valid low", cycle);
        if (sol.q_final !== due.q_final || sol.q_index !== INDEX_W'(due.q_index) ||
            sol.q_known !== due.q_known || sol.q_value !== due.q_value)
          $fatal(
              1,
              "[%0d] query final=%0d index=%0d known=%0d value=%0d, expected %0d %0d %0d %0d",
              cycle,
              sol.q_final,
              sol.q_index,
              sol.q_known,
              sol.q_value,
              due.q_final,
              due.q_index,
              due.q_known,
              due.q_value
          );
        n_queries++;
        exp_query.delete(cycle);
      end else if (sol.q_valid) $fatal(1, "[%0d] q_valid with no query result due", cycle);
      if (exp_done.exists(cycle)) begin
        done_t ending;
        ending = exp_done[cycle];
        if (!sol.done) $fatal(1, "[%0d] done due, not high", cycle);
        check_fields(ending, "done");
        held = ending;
        held_on = 1'b1;
        held_until = -1;
        n_dones++;
        exp_done.delete(cycle);
      end else begin
        if (sol.done) $fatal(1, "[%0d] done with no solve ending", cycle);
        if (held_on && (held_until < 0 || cycle <= held_until)) check_fields(held, "held");
      end
      if (exp_rank_at.exists(cycle)) begin
        exp_rank   = exp_rank_at[cycle];
        rank_known = 1'b1;
        exp_rank_at.delete(cycle);
      end
      if (rank_known) begin
        if (sol.rank !== RANK_W'(exp_rank))
          $fatal(1, "[%0d] rank %0d, expected %0d", cycle, sol.rank, exp_rank);
        n_rank_checks++;
      end
    end
  end

  function automatic void check_fields(done_t fields, string what);
    if (sol.aborted !== fields.aborted || sol.inconsistent !== fields.inconsistent ||
        sol.rank !== RANK_W'(fields.rank) || sol.bad_sample !== SAMPLE_W'(fields.bad_sample) ||
        sol.bad_output !== OUT_W'(fields.bad_output))
      $fatal(
          1,
          "[%0d] %s: aborted=%0d inconsistent=%0d rank=%0d bad=%0d/%0d, expected %0d %0d %0d %0d/%0d",
          cycle,
          what,
          sol.aborted,
          sol.inconsistent,
          sol.rank,
          sol.bad_sample,
          sol.bad_output,
          fields.aborted,
          fields.inconsistent,
          fields.rank,
          fields.bad_sample,
          fields.bad_output
      );
  endfunction

  // ---------------------------------------------------------------- driving
  // The driver sets the inputs for the next cycle one time unit after an edge, with blocking
  // assignments (the unit samples them at the next edge); `cycle` then already names that next
  // cycle.
  task automatic idle_inputs();
    row.valid = 1'b0;
    row.coef = N'($urandom);
    row.rhs = 1'($urandom);
    row.kind = KIND_W'($urandom);
    row.sample = SAMPLE_W'($urandom);
    row.index = INDEX_W'($urandom);
    row.last = 1'($urandom);
    ctl.solve_start = 1'b0;
    ctl.op_abort = 1'b0;
  endtask

  task automatic next_cycle();
    @(posedge clk);
    #1;
    idle_inputs();
  endtask

  int gap_pct;
  int idle_abort_pct;
  int reset_pct;
  bit running;  // between solve_start and the done the vector file expects
  longint last_event;  // cycle of the last row or ABORT strobe of the solve
  longint n_resets;
  longint n_idle_aborts;

  task automatic idle_cycles(int count);
    repeat (count) begin
      if (!running && idle_abort_pct > 0 && $urandom_range(99, 0) < idle_abort_pct) begin
        // An ABORT strobe with nothing running has no effect: no done follows it.
        ctl.op_abort = 1'b1;
        n_idle_aborts++;
      end
      next_cycle();
    end
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    repeat (cycles) next_cycle();
    rst_n = 1'b1;
    exp_query.delete();
    exp_done.delete();
    exp_rank_at.delete();
    rank_known = 1'b0;
    held_on = 1'b0;
    running = 1'b0;
    n_resets++;
  endtask

  // ---------------------------------------------------------------- vector file
  int fd;
  int line_no;
  string vec_path;

  function automatic void fail(string msg);
    $fatal(1, "%s:%0d: %s", vec_path, line_no, msg);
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

  function automatic int dec(string token);
    for (int i = 0; i < token.len(); i++)
    if (token[i] < "0" || token[i] > "9") fail($sformatf("'%s' is not a decimal number", token));
    return token.atoi();
  endfunction

  function automatic logic [31:0] hex(string token);
    for (int i = 0; i < token.len(); i++)
    if (!((token[i] >= "0" && token[i] <= "9") || (token[i] >= "a" && token[i] <= "f") ||
          (token[i] >= "A" && token[i] <= "F")))
      fail($sformatf("'%s' is not a hexadecimal number", token));
    return 32'(token.atohex());
  endfunction

  function automatic void need(string tokens[$], int count);
    if (tokens.size() != count)
      fail($sformatf("%s takes %0d operands, %0d given", tokens[0], count - 1, tokens.size() - 1));
  endfunction

  // One row (with the ABORT strobe in the same cycle for abort_row), its result due next cycle.
  task automatic drive_row(string tokens[$], bit with_abort);
    int kind;
    logic [31:0] coef;
    string expect_text;
    need(tokens, 9);
    kind = dec(tokens[1]);
    coef = hex(tokens[2]);
    if (kind > 2) fail("row kind above 2");
    if ((coef >> N) != 0) fail("coefficients wider than N");
    if (gap_pct > 0) while ($urandom_range(99, 0) < gap_pct) next_cycle();
    row.valid = 1'b1;
    row.coef = coef[N-1:0];
    row.rhs = 1'(dec(tokens[3]));
    row.kind = KIND_W'(kind);
    row.sample = SAMPLE_W'(dec(tokens[4]));
    row.index = INDEX_W'(dec(tokens[5]));
    row.last = 1'(dec(tokens[6]));
    if (with_abort) ctl.op_abort = 1'b1;
    expect_text = tokens[7];
    if (expect_text == "k0" || expect_text == "k1" || expect_text == "u") begin
      query_t result;
      if (kind == 0) fail("an equation row gives no query result");
      result.q_final = (kind == 2);
      result.q_index = dec(tokens[5]);
      result.q_known = (expect_text != "u");
      result.q_value = (expect_text == "k1");
      exp_query[cycle+1] = result;
    end else if (expect_text != "-" && expect_text != "x") fail("unknown row expectation");
    exp_rank_at[cycle+1] = dec(tokens[8]);
    last_event = cycle;
    n_rows++;
    next_cycle();
  endtask

  task automatic run_vectors();
    string tokens[$];
    bit skipping;
    bit finished;
    fd = $fopen(vec_path, "r");
    if (fd == 0) $fatal(1, "cannot open vector file '%s'", vec_path);
    line_no  = 0;
    skipping = 0;
    finished = 0;
    while (!finished) begin
      if (!next_tokens(tokens)) fail("ends without 'end'");
      if (skipping && tokens[0] != "solve" && tokens[0] != "end") continue;
      skipping = 0;
      case (tokens[0])
        "params": begin
          need(tokens, 2);
          if (dec(tokens[1]) != N)
            fail($sformatf("vectors for N=%0d, bench built with N=%0d", dec(tokens[1]), N));
        end
        "solve": begin
          need(tokens, 1);
          idle_cycles($urandom_range(3, 1));
          ctl.solve_start = 1'b1;
          held_until = cycle;
          exp_rank_at[cycle+1] = 0;
          running = 1'b1;
          next_cycle();
          idle_cycles($urandom_range(2, 0));
        end
        "row", "abort_row": begin
          if (!running) fail("row outside a solve");
          if (reset_pct > 0 && $urandom_range(99, 0) < reset_pct) begin
            apply_reset($urandom_range(3, 1));
            skipping = 1;
          end else drive_row(tokens, tokens[0] == "abort_row");
        end
        "abort": begin
          need(tokens, 1);
          ctl.op_abort = 1'b1;
          last_event   = cycle;
          next_cycle();
        end
        "done": begin
          done_t fields;
          need(tokens, 6);
          fields.aborted = 1'(dec(tokens[1]));
          fields.inconsistent = 1'(dec(tokens[2]));
          fields.rank = dec(tokens[3]);
          fields.bad_sample = dec(tokens[4]);
          fields.bad_output = dec(tokens[5]);
          // The done of a solve comes in the cycle after its last row or ABORT strobe.
          if (last_event + 1 < cycle) fail("bench: done cycle already passed");
          exp_done[last_event+1] = fields;
          exp_rank_at[last_event+1] = fields.rank;
          if (last_event + 1 == cycle) next_cycle();
          running = 1'b0;
          idle_cycles(2);
        end
        "end": begin
          need(tokens, 1);
          finished = 1;
        end
        default: fail($sformatf("unknown directive '%s'", tokens[0]));
      endcase
    end
    $fclose(fd);
    idle_cycles(8);
    if (exp_query.size() != 0 || exp_done.size() != 0)
      $fatal(
          1,
          "%0d query results and %0d dones still due at the end",
          exp_query.size(),
          exp_done.size()
      );
  endtask

  // ---------------------------------------------------------------- main
  longint max_cycles;
  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = DEFAULT_MAX_CYCLES;
    wait (cycle > max_cycles);
    $fatal(1, "watchdog: %0d cycles", max_cycles);
  end

  initial begin
    cycle = 0;
    rst_n = 1'b0;
    strobes_quiet = 1'b0;
    rank_known = 1'b0;
    held_on = 1'b0;
    running = 1'b0;
    n_queries = 0;
    n_dones = 0;
    n_rank_checks = 0;
    n_rows = 0;
    n_resets = 0;
    n_idle_aborts = 0;
    idle_inputs();
    trace = $test$plusargs("trace");
    if (!$value$plusargs("vec=%s", vec_path)) $fatal(1, "no +vec=<file>");
    if (!$value$plusargs("gap_pct=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("idle_abort_pct=%d", idle_abort_pct)) idle_abort_pct = 0;
    if (!$value$plusargs("reset_pct=%d", reset_pct)) reset_pct = 0;
    repeat (3) next_cycle();
    rst_n = 1'b1;
    next_cycle();
    strobes_quiet = 1'b1;
    run_vectors();
    if (n_rows == 0 || n_dones == 0) $fatal(1, "bench: no rows or no solve ended");
    if (reset_pct > 0 && n_resets == 0) $fatal(1, "bench: no reset hit a solve");
    $display("%0d rows, %0d query results, %0d dones, %0d rank checks, %0d resets, %0d idle ABORTs",
             n_rows, n_queries, n_dones, n_rank_checks, n_resets, n_idle_aborts);
    $display("TEST PASSED %s", vec_path);
    $finish;
  end
endmodule

// tb_ls_eqgen: unit bench of ls_eqgen. For each configuration and window of the reference
// model's vector file (+vec=<file>) it starts a solve and checks every row on ls_row_if, its
// cycle, kind and tag, and that nothing else is valid (doc/lin_solve.rst, "ls_eqgen"); ABORT
// and reset cut the row walk.
module tb_ls_eqgen #(
    parameter int N = 8,
    parameter int M = 4,
    parameter int L = 2,
    parameter int T_MAX = 16
);
  import lin_solve_pkg::*;

  localparam longint DEFAULT_MAX_CYCLES = 2_000_000;
  localparam int WINDOW_SLOTS = 32;  // every index the read port can name

  logic   clk;
  logic   rst_n;
  longint cycle;
  initial clk = 1'b0;
  always #5 clk = ~clk;

  ls_ctl_if ctl ();
  ls_cfg_if #(
      .N(N),
      .M(M),
      .L(L)
  ) cfg ();
  ls_win_if #(
      .M(M),
      .L(L)
  ) win ();
  ls_row_if #(.N(N)) row ();

  ls_eqgen #(
      .N(N),
      .M(M),
      .L(L),
      .T_MAX(T_MAX)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl.eqgen),
      .cfg  (cfg.eqgen),
      .win  (win.reader),
      .row  (row.gen)
  );

  // The window's combinational read port: samples beyond the window hold random values that
  // no row may depend on.
  logic [L-1:0] win_u[WINDOW_SLOTS];
  logic [M-1:0] win_y[WINDOW_SLOTS];
  always_comb begin
    win.rd_u = win_u[win.rd_index];
    win.rd_y = win_y[win.rd_index];
  end

  // ---------------------------------------------------------------- expectations per cycle
  typedef struct {
    logic [N-1:0] coef;
    bit rhs;
    int kind;
    int sample;
    int index;
    bit last;
    int line;
  } row_t;

  row_t exp_row[longint];  // cycle -> the row due in it
  bit rows_quiet;  // row.valid must be low unless a row is due
  longint n_rows;
  longint n_solves;
  longint n_aborts;
  longint n_resets;
  bit trace;

  always @(posedge clk) begin : monitor
    cycle <= cycle + 1;
    if (trace)
      $display(
          "[%0d] rst_n=%0d start=%0d abort=%0d idx=%0d row v=%0d %h|%0d kind=%0d t=%0d i=%0d last=%0d",
          cycle,
          rst_n,
          ctl.solve_start,
          ctl.op_abort,
          win.rd_index,
          row.valid,
          row.coef,
          row.rhs,
          row.kind,
          row.sample,
          row.index,
          row.last
      );
    if (rst_n && rows_quiet) begin
      if ($isunknown(row.valid)) $fatal(1, "[%0d] X on row.valid", cycle);
      if (exp_row.exists(cycle)) begin
        row_t due;
        due = exp_row[cycle];
        if (!row.valid) $fatal(1, "[%0d] row of vector line %0d due, valid low", cycle, due.line);
        if (row.coef !== due.coef || row.rhs !== due.rhs || row.kind !== KIND_W'(due.kind) ||
            row.sample !== SAMPLE_W'(due.sample) || row.index !== INDEX_W'(due.index) ||
            row.last !== due.last)
          $fatal(
              1,
              "[%0d] row %h|%0d kind=%0d tag=%0d/%0d last=%0d, expected %h|%0d kind=%0d tag=%0d/%0d last=%0d (vector line %0d)",
              cycle,
              row.coef,
              row.rhs,
              row.kind,
              row.sample,
              row.index,
              row.last,
              due.coef,
              due.rhs,
              due.kind,
              due.sample,
              due.index,
              due.last,
              due.line
          );
        n_rows++;
        exp_row.delete(cycle);
      end else if (row.valid) $fatal(1, "[%0d] row valid with none due", cycle);
    end
  end

  // ---------------------------------------------------------------- driving
  // Inputs change one time unit after an edge, by blocking assignment; `cycle` then names the
  // cycle they are in.
  task automatic next_cycle();
    @(posedge clk);
    #1;
    ctl.solve_start = 1'b0;
    ctl.op_abort = 1'b0;
    ctl.cap_start = 1'b0;
  endtask

  int reset_pct;
  int idle_abort_pct;

  task automatic idle_cycles(int count);
    repeat (count) begin
      if (idle_abort_pct > 0 && $urandom_range(99, 0) < idle_abort_pct) ctl.op_abort = 1'b1;
      next_cycle();
    end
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

  function automatic logic [31:0] fits(string token, int width, string what);
    logic [31:0] value;
    value = hex(token);
    if (width < 32 && (value >> width) != 0)
      fail($sformatf("%s %s wider than %0d bits", what, token, width));
    return value;
  endfunction

  // One solve: cfg and window are set at least a cycle ahead, solve_start in cycle s, the rows
  // due in s+2 .. s+R+1; with solve_abort X the ABORT strobe is in s+X and the vector file
  // lists only the rows valid up to it.
  task automatic run_solve(int abort_delta, ref row_t rows[$]);
    longint start;
    bit do_reset;
    int reset_at;
    idle_cycles($urandom_range(3, 1));
    ctl.solve_start = 1'b1;
    start = cycle;
    foreach (rows[k]) exp_row[start+2+k] = rows[k];
    do_reset = reset_pct > 0 && $urandom_range(99, 0) < reset_pct;
    reset_at = $urandom_range(rows.size() + 1, 1);
    n_solves++;
    for (int delta = 1; delta <= rows.size() + 6; delta++) begin
      next_cycle();
      if (abort_delta == delta) begin
        ctl.op_abort = 1'b1;
        n_aborts++;
      end
      if (do_reset && delta == reset_at) begin
        // A reset stops the walk: no row is due after it.
        rst_n = 1'b0;
        for (longint c = cycle; c < start + rows.size() + 8; c++) exp_row.delete(c);
        next_cycle();
        next_cycle();
        rst_n = 1'b1;
        n_resets++;
        break;
      end
    end
    idle_cycles(2);
  endtask

  task automatic run_vectors();
    string tokens[$];
    row_t rows[$];
    int abort_delta;
    bit finished;
    int dim_n;
    int length;
    fd = $fopen(vec_path, "r");
    if (fd == 0) $fatal(1, "cannot open vector file '%s'", vec_path);
    line_no  = 0;
    finished = 0;
    while (!finished) begin
      if (!next_tokens(tokens)) fail("ends without 'end'");
      case (tokens[0])
        "params": begin
          need(tokens, 5);
          if (dec(
                  tokens[1]
              ) != N || dec(
                  tokens[2]
              ) != M || dec(
                  tokens[3]
              ) != L || dec(
                  tokens[4]
              ) != T_MAX)
            fail($sformatf(
                 "vectors for other parameters than N=%0d M=%0d L=%0d T_MAX=%0d", N, M, L, T_MAX));
        end
        "cfg": begin
          need(tokens, 5);
          dim_n = dec(tokens[1]);
          length = dec(tokens[4]);
          cfg.dim_n = DIM_N_W'(dim_n);
          cfg.dim_m = DIM_M_W'(dec(tokens[2]));
          cfg.dim_l = DIM_L_W'(dec(tokens[3]));
          cfg.win_len = LEN_W'(length);
          rows.delete();
          abort_delta = 0;
        end
        "A", "B": begin
          need(tokens, N + 1);
          for (int r = 0; r < N; r++) begin
            if (tokens[0] == "A") cfg.a_rows[r] = N'(fits(tokens[r+1], N, "A row"));
            else cfg.b_rows[r] = L'(fits(tokens[r+1], L, "B row"));
          end
        end
        "C", "D": begin
          need(tokens, M + 1);
          for (int i = 0; i < M; i++) begin
            if (tokens[0] == "C") cfg.c_rows[i] = N'(fits(tokens[i+1], N, "C row"));
            else cfg.d_rows[i] = L'(fits(tokens[i+1], L, "D row"));
          end
        end
        "win": begin
          int index;
          need(tokens, 4);
          index = dec(tokens[1]);
          if (index >= T_MAX) fail("window index beyond T_MAX");
          win_u[index] = L'(fits(tokens[2], L, "u"));
          win_y[index] = M'(fits(tokens[3], M, "y"));
        end
        "solve": begin
          need(tokens, 1);
          abort_delta = 0;
        end
        "solve_abort": begin
          need(tokens, 2);
          abort_delta = dec(tokens[1]);
          if (abort_delta < 1) fail("ABORT before the cycle after solve_start");
        end
        "row": begin
          row_t entry;
          need(tokens, 7);
          entry.coef = N'(fits(tokens[1], N, "coefficients"));
          entry.rhs = 1'(dec(tokens[2]));
          entry.kind = dec(tokens[3]);
          entry.sample = dec(tokens[4]);
          entry.index = dec(tokens[5]);
          entry.last = 1'(dec(tokens[6]));
          entry.line = line_no;
          rows.push_back(entry);
        end
        "rows_end": begin
          need(tokens, 1);
          if (abort_delta == 0 && (rows.size() == 0 || !rows[$].last))
            fail("a solve without ABORT must end with its last row");
          for (int slot = T_MAX; slot < WINDOW_SLOTS; slot++) begin
            win_u[slot] = L'($urandom);
            win_y[slot] = M'($urandom);
          end
          run_solve(abort_delta, rows);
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
    if (exp_row.size() != 0) $fatal(1, "%0d rows still due at the end", exp_row.size());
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
    rows_quiet = 1'b0;
    n_rows = 0;
    n_solves = 0;
    n_aborts = 0;
    n_resets = 0;
    ctl.solve_start = 1'b0;
    ctl.op_abort = 1'b0;
    ctl.cap_start = 1'b0;
    ctl.cap_len = '0;
    trace = $test$plusargs("trace");
    for (int slot = 0; slot < WINDOW_SLOTS; slot++) begin
      win_u[slot] = L'($urandom);
      win_y[slot] = M'($urandom);
    end
    if (!$value$plusargs("vec=%s", vec_path)) $fatal(1, "no +vec=<file>");
    if (!$value$plusargs("reset_pct=%d", reset_pct)) reset_pct = 0;
    if (!$value$plusargs("idle_abort_pct=%d", idle_abort_pct)) idle_abort_pct = 0;
    repeat (3) next_cycle();
    rst_n = 1'b1;
    next_cycle();
    rows_quiet = 1'b1;
    run_vectors();
    if (n_rows == 0) $fatal(1, "bench: no row checked");
    if (reset_pct > 0 && n_resets == 0) $fatal(1, "bench: no reset hit a solve");
    $display("%0d solves, %0d rows checked, %0d ABORTs, %0d resets", n_solves, n_rows, n_aborts,
             n_resets);
    $display("TEST PASSED %s", vec_path);
    $finish;
  end
endmodule

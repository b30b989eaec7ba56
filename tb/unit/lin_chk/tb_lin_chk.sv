// tb_lin_chk: unit bench of lin_chk. A GF(2) linear automaton s(t+1)=As+Bu, y=Cs+Du drives the
// tap; the bench derives the reconstruction rows by its own Gaussian elimination over GF(2) and
// checks records, alarm, count and LIN_MISMATCH words against its model (doc/spec.rst, "lin_chk").
// Worked example: D. V. Speransky, "Lectures on the Theory of Experiments with Finite Automata",
// lecture "Linear automata essentially without information loss".
module tb_lin_chk;
  localparam int M = 4;
  localparam int L = 2;
  localparam int K_MAX = 4;
  localparam int MASK_W = M * K_MAX;
  localparam int MAX_N = 8;  // largest state size of the bench's automata
  localparam int SAMPLE_MAX = 2 ** 19 - 1;
  localparam int REPORT_LAT = 2;  // bench bound: report offered within this many cycles

  string test_name;
  bit debug_on;
  int m_k_of_rec;
  int order_now;
  int rec_gen;
  int m_gen;
  bit measure_port_lat;

  // ---------------------------------------------------------------- clock, reset, DUT
  logic clk;
  logic rst_n;
  longint cycle;
  initial clk = 1'b0;
  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic lin_valid;
  logic [L-1:0] lin_u;
  logic [M-1:0] lin_y;
  logic lin_rec_valid;
  logic [L-1:0] lin_rec_u;
  logic lin_rec_checked;
  logic lin_rec_mismatch;
  logic lin_alarm;

  ctl_lin_if #(
      .M(M),
      .K_MAX(K_MAX)
  ) ctl_if ();
  word_stream_if rep_if ();

  lin_chk #(
      .M(M),
      .L(L),
      .K_MAX(K_MAX)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .lin_valid(lin_valid),
      .lin_u(lin_u),
      .lin_y(lin_y),
      .lin_rec_valid(lin_rec_valid),
      .lin_rec_u(lin_rec_u),
      .lin_rec_checked(lin_rec_checked),
      .lin_rec_mismatch(lin_rec_mismatch),
      .lin_alarm(lin_alarm),
      .ctl(ctl_if.lin),
      .rep(rep_if.src)
  );

  function automatic int unsigned rnd(int unsigned lo, int unsigned hi);
    return $urandom_range(hi, lo);
  endfunction

  // ---------------------------------------------------------------- linear automaton
  // Rows as bit vectors: a[i] over the state, b[i] over u, c[j] over the state, d[j] over u.
  int sys_n;
  logic [MAX_N-1:0] sys_a[MAX_N];
  logic [L-1:0] sys_b[MAX_N];
  logic [MAX_N-1:0] sys_c[M];
  logic [L-1:0] sys_d[M];
  logic [MAX_N-1:0] sys_s;

  function automatic logic [M-1:0] sys_out(logic [MAX_N-1:0] state, logic [L-1:0] u);
    logic [M-1:0] y;
    for (int j = 0; j < M; j++) y[j] = ^(sys_c[j] & state) ^ ^(sys_d[j] & u);
    return y;
  endfunction

  function automatic logic [MAX_N-1:0] sys_next(logic [MAX_N-1:0] state, logic [L-1:0] u);
    logic [MAX_N-1:0] next;
    next = '0;
    for (int i = 0; i < sys_n; i++) next[i] = ^(sys_a[i] & state) ^ ^(sys_b[i] & u);
    return next;
  endfunction

  // Column of G(k) (the window y(t0..t0+k-1) as a linear map of u(t0..t0+k-1) and s(t0)) as a
  // window bit vector, bit d*M+j for y_j at position d.
  function automatic logic [MASK_W-1:0] g_column(int k, bit is_state, int e, int idx);
    logic [MAX_N-1:0] ca[M];  // rows of C A^p
    logic [MAX_N-1:0] bcol;
    logic [MAX_N-1:0] unit;
    logic [MASK_W-1:0] col;
    col  = '0;
    bcol = '0;
    for (int l = 0; l < sys_n; l++) bcol[l] = sys_b[l][idx];
    unit = '0;
    unit[idx] = 1'b1;
    for (int j = 0; j < M; j++) ca[j] = sys_c[j];
    for (int d = 0; d < k; d++) begin
      // ca holds C A^d here.
      for (int j = 0; j < M; j++) begin
        if (is_state) col[d*M+j] = ^(ca[j] & unit);
        else if (d == e) col[d*M+j] = sys_d[j][idx];
        else if (d > e) col[d*M+j] = 1'b0;  // filled below from C A^(d-1-e) B
      end
      for (int j = 0; j < M; j++) begin
        logic [MAX_N-1:0] next_row;
        next_row = '0;
        for (int l = 0; l < sys_n; l++) if (ca[j][l]) next_row ^= sys_a[l];
        ca[j] = next_row;
      end
    end
    if (!is_state) begin
      for (int j = 0; j < M; j++) ca[j] = sys_c[j];
      for (int p = 0; p + e + 1 < k; p++) begin
        for (int j = 0; j < M; j++) col[(p+e+1)*M+j] = ^(ca[j] & bcol);
        for (int j = 0; j < M; j++) begin
          logic [MAX_N-1:0] next_row;
          next_row = '0;
          for (int l = 0; l < sys_n; l++) if (ca[j][l]) next_row ^= sys_a[l];
          ca[j] = next_row;
        end
      end
    end
    return col;
  endfunction

  // Rows r_i with r_i . G(k) = unit vector on u_i(t0): solved by Gaussian elimination over GF(2)
  // on the transposed system; free unknowns are set at random. Returns 0 if some row has none.
  logic [MASK_W-1:0] sol_rows[L];
  function automatic bit solve_rows(int k, bit random_free);
    logic [MASK_W-1:0] eq_c[2*MAX_N+K_MAX*L];
    bit eq_r[2*MAX_N+K_MAX*L];
    int pivot_col[2*MAX_N+K_MAX*L];
    logic [MASK_W-1:0] cols[2*MAX_N+K_MAX*L];
    bit targets[2*MAX_N+K_MAX*L];
    int neq;
    int rank;
    logic [MASK_W-1:0] sol;
    logic [MASK_W-1:0] pivots;
    for (int target = 0; target < n_l; target++) begin
      neq = 0;
      for (int e = 0; e < k; e++)
      for (int i = 0; i < L; i++) begin
        cols[neq] = g_column(k, 1'b0, e, i);
        targets[neq] = (e == 0 && i == target);
        neq++;
      end
      for (int l = 0; l < sys_n; l++) begin
        cols[neq] = g_column(k, 1'b1, 0, l);
        targets[neq] = 1'b0;
        neq++;
      end
      for (int r = 0; r < neq; r++) begin
        eq_c[r] = cols[r];
        eq_r[r] = targets[r];
      end
      rank   = 0;
      pivots = '0;
      for (int p = 0; p < k * M; p++) begin
        int found;
        found = -1;
        for (int r = rank; r < neq; r++) if (found < 0 && eq_c[r][p]) found = r;
        if (found >= 0) begin
          logic [MASK_W-1:0] tc;
          bit tr;
          tc = eq_c[found];
          tr = eq_r[found];
          eq_c[found] = eq_c[rank];
          eq_r[found] = eq_r[rank];
          eq_c[rank] = tc;
          eq_r[rank] = tr;
          for (int r = 0; r < neq; r++) begin
            if (r != rank && eq_c[r][p]) begin
              eq_c[r] ^= eq_c[rank];
              eq_r[r] ^= eq_r[rank];
            end
          end
          pivot_col[rank] = p;
          pivots[p] = 1'b1;
          rank++;
        end
      end
      for (int r = rank; r < neq; r++) if (eq_r[r]) return 1'b0;
      sol = '0;
      if (random_free) sol = MASK_W'($urandom()) & ~pivots & MASK_W'((1 << (k * M)) - 1);
      for (int r = 0; r < rank; r++) sol[pivot_col[r]] = eq_r[r] ^ ^(eq_c[r] & sol & ~pivots);
      // Self-check of the solution against every column.
      for (int r = 0; r < neq; r++)
      if (^(cols[r] & sol) != targets[r]) $fatal(1, "bench elimination produced a wrong row");
      sol_rows[target] = sol;
    end
    return 1'b1;
  endfunction

  // Loop bounds in variables keep the simulator from unrolling the elimination.
  int n_kmax;
  int n_l;
  function automatic int min_order();
    int order;
    order = 0;
    for (int k = 1; k <= n_kmax; k++) if (order == 0 && solve_rows(k, 1'b0)) order = k;
    return order;
  endfunction

  function automatic void random_system(int n);
    int d_mode;
    sys_n  = n;
    d_mode = rnd(0, 3);
    for (int i = 0; i < MAX_N; i++) begin
      sys_a[i] = (i < n) ? MAX_N'($urandom()) & MAX_N'((1 << n) - 1) : '0;
      sys_b[i] = (i < n) ? L'($urandom()) : '0;
    end
    for (int j = 0; j < M; j++) begin
      sys_c[j] = MAX_N'($urandom()) & MAX_N'((1 << n) - 1);
      sys_d[j] = L'($urandom());
      if (d_mode == 1) sys_d[j][L-1] = 1'b0;
      if (d_mode == 2) sys_d[j] = '0;
      if (d_mode == 3 && j > 0) sys_d[j] = '0;
    end
  endfunction

  // Fallback of order exactly k: u_1 seen at once, u_L through a k-1 stage delay line, other
  // inputs direct; one autonomous state bit for noise; outputs mixed by an invertible matrix.
  function automatic void constructed_system(int k);
    logic [M-1:0] y_rows[M];  // y_j before mixing, as (state, u) rows
    logic [MAX_N-1:0] c0[M];
    logic [L-1:0] d0[M];
    logic [M-1:0] mix[M];
    int rank;
    sys_n = k;  // k-1 delay stages and one noise bit
    for (int i = 0; i < MAX_N; i++) begin
      sys_a[i] = '0;
      sys_b[i] = '0;
    end
    if (k >= 2) sys_b[0][L-1] = 1'b1;
    for (int i = 1; i < k - 1; i++) sys_a[i][i-1] = 1'b1;
    sys_a[k-1][k-1] = 1'b1;  // the noise bit keeps its random initial value
    for (int j = 0; j < M; j++) begin
      c0[j] = '0;
      d0[j] = '0;
    end
    for (int i = 0; i < L - 1; i++) d0[i][i] = 1'b1;
    if (k >= 2) c0[L-1][k-2] = 1'b1;
    else d0[L-1][L-1] = 1'b1;
    c0[L-1][k-1] = 1'b1;  // noise on the delayed output, removed by the rows through y_M
    if (L < M) c0[M-1][k-1] = 1'b1;
    do begin
      for (int j = 0; j < M; j++) mix[j] = M'($urandom());
      rank = gf2_rank_m(mix);
    end while (rank < M);
    for (int j = 0; j < M; j++) begin
      sys_c[j] = '0;
      sys_d[j] = '0;
      for (int q = 0; q < M; q++) begin
        if (mix[j][q]) begin
          sys_c[j] ^= c0[q];
          sys_d[j] ^= d0[q];
        end
      end
    end
  endfunction

  function automatic int gf2_rank_m(logic [M-1:0] rows_in[M]);
    logic [M-1:0] rows[M];
    int rank;
    rows = rows_in;
    rank = 0;
    for (int p = 0; p < M; p++) begin
      int found;
      found = -1;
      for (int r = rank; r < M; r++) if (found < 0 && rows[r][p]) found = r;
      if (found >= 0) begin
        logic [M-1:0] tmp;
        tmp = rows[found];
        rows[found] = rows[rank];
        rows[rank] = tmp;
        for (int r = 0; r < M; r++) if (r != rank && rows[r][p]) rows[r] ^= rows[rank];
        rank++;
      end
    end
    return rank;
  endfunction

  // An automaton of order exactly k, with its reconstruction rows in sol_rows.
  function automatic void system_of_order(int k);
    int tries;
    int order;
    tries = 0;
    do begin
      if (tries < 3000) random_system(rnd(1, MAX_N));
      else constructed_system(k);
      order = min_order();
      tries++;
    end while (order != k && tries <= 3000);
    if (order != k) $fatal(1, "bench: constructed automaton has order %0d, not %0d", order, k);
    $display("order %0d: %s automaton after %0d tries (n=%0d)", k,
             (tries > 3000) ? "constructed" : "random", tries, sys_n);
    if (!solve_rows(k, 1'b1)) $fatal(1, "bench: no rows at order %0d", k);
    print_system();
    sys_s = MAX_N'($urandom()) & MAX_N'((1 << sys_n) - 1);
  endfunction

  // One process builds the automata, so the elimination is compiled once.
  int svc_order;
  bit svc_req;
  initial begin : system_service
    forever begin
      wait (svc_req);
      system_of_order(svc_order);
      svc_req = 1'b0;
    end
  end

  task automatic make_system(int k);
    svc_order = k;
    svc_req   = 1'b1;
    wait (!svc_req);
  endtask

  function automatic void print_system();
    string line;
    line = "";
    for (int i = 0; i < sys_n; i++)
    line = {line, $sformatf(" A%0d=%b B%0d=%b", i, sys_a[i], i, sys_b[i])};
    $display("  %s", line);
    line = "";
    for (int j = 0; j < M; j++)
    line = {line, $sformatf(" C%0d=%b D%0d=%b", j, sys_c[j], j, sys_d[j])};
    $display("  %s", line);
    line = "";
    for (int i = 0; i < L; i++) line = {line, $sformatf(" row%0d=%h", i, sol_rows[i])};
    $display("  %s", line);
  endfunction

  // The lecture's example: n = m = 4, l = 2 (A = I).
  function automatic void lecture_system();
    sys_n = 4;
    for (int i = 0; i < MAX_N; i++) begin
      sys_a[i] = '0;
      sys_b[i] = '0;
    end
    for (int i = 0; i < 4; i++) sys_a[i][i] = 1'b1;
    // B rows (u1,u2): (1,0) (0,0) (1,1) (0,1); bit 0 is u1.
    sys_b[0] = 2'b01;
    sys_b[1] = 2'b00;
    sys_b[2] = 2'b11;
    sys_b[3] = 2'b10;
    // C rows over (s1..s4), bit 0 is s1: y1 = s2, y2 = s4, y3 = 0, y4 = s2.
    sys_c[0] = 8'b0000_0010;
    sys_c[1] = 8'b0000_1000;
    sys_c[2] = 8'b0000_0000;
    sys_c[3] = 8'b0000_0010;
    // D: y1 = u1.
    sys_d[0] = 2'b01;
    sys_d[1] = 2'b00;
    sys_d[2] = 2'b00;
    sys_d[3] = 2'b00;
  endfunction

  // ---------------------------------------------------------------- tap driver
  int gap_pct;
  bit drive_sys;  // samples come from the automaton; else from direct_q
  logic [M-1:0] fault_y;  // XOR on the outputs of the next sample
  logic [L-1:0] fault_u;  // the tap shows u ^ fault_u while the block gets u
  bit fault_armed;
  typedef struct packed {
    logic [L-1:0] u;
    logic [M-1:0] y;
  } sample_t;
  sample_t direct_q[$];
  longint n_samples;
  longint fault_cycle_q[$];  // cycles of samples with an input-tap fault

  always @(posedge clk) begin : tap_driver
    logic v;
    logic [L-1:0] u;
    logic [M-1:0] y;
    v = 1'b0;
    u = L'($urandom());
    y = M'($urandom());
    if (direct_q.size() > 0) begin
      sample_t smp;
      smp = direct_q.pop_front();
      v   = 1'b1;
      u   = smp.u;
      y   = smp.y;
    end else if (drive_sys && rnd(0, 99) >= gap_pct) begin
      v = 1'b1;
      y = sys_out(sys_s, u);
      sys_s = sys_next(sys_s, u);
      if (fault_armed) begin
        y = y ^ fault_y;
        if (measure_port_lat && fault_u != 0) fault_cycle_q.push_back(cycle + 1);
        u = u ^ fault_u;
        fault_armed = 1'b0;
      end
    end
    lin_valid <= v;
    lin_u <= u;
    lin_y <= y;
    if (v) n_samples++;
  end

  // The lin_rec outputs and lin_alarm come from registers: between the edges, change the tap
  // and look again.
  longint n_probes;
  always @(posedge clk) begin : comb_probe
    logic [L+3:0] before_flip;
    logic keep_valid;
    logic [L-1:0] keep_u;
    logic [M-1:0] keep_y;
    if (rst_n) begin
      #2;
      before_flip = {lin_rec_valid, lin_rec_u, lin_rec_checked, lin_rec_mismatch, lin_alarm};
      keep_valid = lin_valid;
      keep_u = lin_u;
      keep_y = lin_y;
      lin_valid = !keep_valid;
      lin_u = ~keep_u;
      lin_y = ~keep_y;
      #1;
      if (before_flip !== {lin_rec_valid, lin_rec_u, lin_rec_checked, lin_rec_mismatch, lin_alarm})
        $fatal(1, "[%0d] a lin_rec output or lin_alarm follows the tap in the same cycle", cycle);
      lin_valid = keep_valid;
      lin_u = keep_u;
      lin_y = keep_y;
      n_probes++;
    end
  end

  // ---------------------------------------------------------------- control and result side
  int   rep_ready_pct;
  logic rep_ready;
  assign rep_if.ready = rep_ready;
  always @(posedge clk) rep_ready <= (rnd(0, 99) < rep_ready_pct);

  // One control strobe per cycle from one process: row staging or a commit.
  typedef struct packed {
    logic is_commit;
    logic [2:0] row;
    logic [MASK_W-1:0] mask;
    logic [3:0] k;
  } ctl_req_t;
  ctl_req_t ctl_q[$];
  longint ctl_pushed;
  longint ctl_issued;

  always @(posedge clk) begin : ctl_driver
    if (ctl_q.size() > 0) begin
      ctl_req_t req;
      req = ctl_q.pop_front();
      ctl_if.row_wr <= !req.is_commit;
      ctl_if.commit <= req.is_commit;
      ctl_if.row_idx <= req.is_commit ? 3'($urandom()) : req.row;
      ctl_if.row_mask <= req.is_commit ? MASK_W'($urandom()) : req.mask;
      ctl_if.commit_k <= req.is_commit ? req.k : 4'($urandom());
      ctl_issued <= ctl_issued + 1;
    end else begin
      ctl_if.row_wr   <= 1'b0;
      ctl_if.commit   <= 1'b0;
      ctl_if.row_idx  <= 3'($urandom());
      ctl_if.row_mask <= MASK_W'($urandom());
      ctl_if.commit_k <= 4'($urandom());
    end
  end

  // Returns at the edge where the strobe takes effect.
  task automatic issue(ctl_req_t req);
    longint id;
    id = ctl_pushed;
    ctl_pushed++;
    ctl_q.push_back(req);
    @(posedge clk);
    while (ctl_issued <= id) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic strobe_row(int row, logic [MASK_W-1:0] mask);
    ctl_req_t req;
    req.is_commit = 1'b0;
    req.row = 3'(row);
    req.mask = mask;
    req.k = '0;
    issue(req);
  endtask

  task automatic strobe_commit(int k);
    ctl_req_t req;
    req.is_commit = 1'b1;
    req.row = '0;
    req.mask = '0;
    req.k = 4'(k);
    issue(req);
  endtask

  // Stages rows (with noise in the window positions the order does not use) and commits.
  task automatic load_rows(int k, bit noise);
    for (int i = 0; i < L; i++) begin
      logic [MASK_W-1:0] mask;
      mask = sol_rows[i];
      if (noise && k < K_MAX) mask |= MASK_W'($urandom()) & ~MASK_W'((1 << (k * M)) - 1);
      strobe_row(i, mask);
    end
    strobe_commit(k);
  endtask

  // ---------------------------------------------------------------- reference model
  typedef struct packed {
    logic [L-1:0] u;
    logic [M-1:0] y;
    longint cyc;
  } hist_t;
  hist_t hist[$];  // the last K_MAX samples, newest last
  logic [MASK_W-1:0] m_staged[L];
  logic [MASK_W-1:0] m_rows[L];
  int m_k;
  longint m_since;  // samples taken since the last commit
  bit m_alarm;
  int m_count;
  int m_count_prev;
  logic [31:0] exp_report[$];
  longint exp_report_due;
  bit exp_report_seen;
  bit rec_due;  // a record is due in this cycle
  logic [L-1:0] rec_u_exp;
  bit rec_checked_exp;
  bit rec_mismatch_exp;
  longint rec_u_cycle;  // cycle of the sample whose input the due record reconstructs
  bit rep_hold_prev;
  logic [31:0] rep_data_prev;
  logic rst_prev;
  bit seen_reset;
  int count_settle;

  // Statistics for the report.
  longint n_checked;
  longint n_mismatch;
  longint n_records;
  int unchecked_run;  // unchecked records since the last commit, before the first checked one
  bit counting_flush;
  int flush_log_k[$];
  int flush_log_unchecked[$];
  int lat_max[K_MAX+1];
  int lat_min[K_MAX+1];
  int lat_n[K_MAX+1];
  longint reports_seen;
  logic [31:0] report_log[$];

  function automatic logic [31:0] lin_verdict(longint sample, logic [L-1:0] bits);
    longint sat;
    sat = (sample > SAMPLE_MAX) ? SAMPLE_MAX : sample;
    return {2'b00, 3'd5, 19'(sat), 8'(bits)};
  endfunction

  function automatic void model_reset();
    hist.delete();
    for (int i = 0; i < L; i++) begin
      m_staged[i] = '0;
      m_rows[i]   = '0;
    end
    m_k = 0;
    m_since = 0;
    m_alarm = 1'b0;
    m_count = 0;
    m_count_prev = 0;
    exp_report.delete();
    rec_due = 1'b0;
    rep_hold_prev = 1'b0;
    counting_flush = 1'b0;
    m_gen++;
  endfunction

  // Ends the count of unchecked records after a commit at its first checked record.
  function automatic void finish_flush_count();
    if (counting_flush) begin
      flush_log_k.push_back(m_k);
      flush_log_unchecked.push_back(unchecked_run);
      if (unchecked_run != m_k - 1)
        $fatal(
            1,
            "[%0d] %0d unchecked records after the commit of k=%0d, spec: k-1",
            cycle,
            unchecked_run,
            m_k
        );
      counting_flush = 1'b0;
    end
  endfunction

  always @(posedge clk) begin : monitor
    if (!rst_n) begin
      if (seen_reset && !rst_prev) begin
        if (lin_rec_valid || lin_alarm || rep_if.valid || ctl_if.armed || ctl_if.alarm
            || ctl_if.mismatch_count != 0)
          $fatal(1, "[%0d] in reset: record, alarm, armed, count or report not cleared", cycle);
      end
      seen_reset = 1'b1;
      model_reset();
    end else if (seen_reset) begin
      // ---- the record of the previous cycle's sample
      if (!rst_prev) rec_due = 1'b0;  // a sample in the last reset cycle has no record
      if ($isunknown(lin_rec_valid) || $isunknown(lin_alarm) || $isunknown(rep_if.valid))
        $fatal(1, "[%0d] X on a control output", cycle);
      if (lin_rec_valid !== rec_due)
        $fatal(
            1,
            "[%0d] lin_rec_valid %0d, expected %0d (one record per sample, next cycle)",
            cycle,
            lin_rec_valid,
            rec_due
        );
      if (rec_due) begin
        n_records++;
        if (lin_rec_checked !== rec_checked_exp || lin_rec_mismatch !== rec_mismatch_exp)
          $fatal(
              1,
              "[%0d] record checked/mismatch %0d/%0d, expected %0d/%0d (k=%0d, since=%0d)",
              cycle,
              lin_rec_checked,
              lin_rec_mismatch,
              rec_checked_exp,
              rec_mismatch_exp,
              m_k,
              m_since
          );
        if (rec_checked_exp && lin_rec_u !== rec_u_exp)
          $fatal(1, "[%0d] lin_rec_u %b, expected %b", cycle, lin_rec_u, rec_u_exp);
        if (rec_checked_exp) begin
          n_checked++;
          if (rec_gen == m_gen) finish_flush_count();
        end else if (counting_flush && rec_gen == m_gen) begin
          unchecked_run++;
        end
        if (rec_mismatch_exp) begin
          longint lat;
          n_mismatch++;
          lat = cycle - rec_u_cycle;
          if (lat < lat_min[m_k_of_rec]) lat_min[m_k_of_rec] = int'(lat);
          if (lat > lat_max[m_k_of_rec]) lat_max[m_k_of_rec] = int'(lat);
          lat_n[m_k_of_rec]++;
        end
      end
      if (lin_alarm !== m_alarm || ctl_if.alarm !== m_alarm)
        $fatal(
            1,
            "[%0d] lin_alarm %0d / ctl.alarm %0d, expected %0d",
            cycle,
            lin_alarm,
            ctl_if.alarm,
            m_alarm
        );
      if (ctl_if.armed !== (m_k != 0))
        $fatal(1, "[%0d] armed %0d, expected %0d", cycle, ctl_if.armed, m_k != 0);
      // The count may follow its record by one cycle.
      if (ctl_if.mismatch_count != 7'(m_count) && ctl_if.mismatch_count != 7'(m_count_prev))
        $fatal(1, "[%0d] mismatch_count %0d, expected %0d", cycle, ctl_if.mismatch_count, m_count);
      m_count_prev = m_count;

      // ---- report stream
      if (rep_hold_prev && (!rep_if.valid || rep_if.data !== rep_data_prev))
        $fatal(1, "[%0d] LIN_MISMATCH word withdrawn or changed under back-pressure", cycle);
      if (rep_if.valid) begin
        if (exp_report.size() == 0)
          $fatal(1, "[%0d] unexpected LIN_MISMATCH word %h", cycle, rep_if.data);
        exp_report_seen = 1'b1;
        if (rep_if.ready) begin
          logic [31:0] word;
          word = exp_report.pop_front();
          report_log.push_back(rep_if.data);
          reports_seen++;
          if (rep_if.data !== word)
            $fatal(1, "[%0d] LIN_MISMATCH word %h, expected %h", cycle, rep_if.data, word);
        end
      end
      rep_hold_prev = rep_if.valid && !rep_if.ready;
      rep_data_prev = rep_if.data;
      if (exp_report.size() > 0 && !exp_report_seen && cycle > exp_report_due)
        $fatal(1, "[%0d] LIN_MISMATCH word %h not offered in time", cycle, exp_report[0]);

      // ---- this cycle's sample, under the configuration before this edge's commit
      rec_due = 1'b0;
      if (lin_valid) begin
        hist_t h;
        h.u   = lin_u;
        h.y   = lin_y;
        h.cyc = cycle;
        hist.push_back(h);
        if (hist.size() > K_MAX) void'(hist.pop_front());
        rec_due = 1'b1;
        rec_checked_exp = (m_k >= 1) && (m_since + 1 >= m_k);
        rec_mismatch_exp = 1'b0;
        m_k_of_rec = m_k;
        rec_gen = m_gen;
        if (rec_checked_exp) begin
          logic [MASK_W-1:0] window;
          logic [L-1:0] applied;
          window = '0;
          for (int d = 0; d < m_k; d++)
          for (int j = 0; j < M; j++) window[d*M+j] = hist[hist.size()-m_k+d].y[j];
          for (int i = 0; i < L; i++) rec_u_exp[i] = ^(m_rows[i] & window);
          applied = hist[hist.size()-m_k].u;
          rec_u_cycle = hist[hist.size()-m_k].cyc;
          rec_mismatch_exp = (rec_u_exp != applied);
          if (debug_on && rec_mismatch_exp)
            $display(
                "[%0d] model mismatch: k=%0d since=%0d window=%h rows=%h,%h u'=%b u=%b s=%b",
                cycle,
                m_k,
                m_since,
                window,
                m_rows[0],
                m_rows[1],
                rec_u_exp,
                applied,
                sys_s
            );
          if (rec_mismatch_exp) begin
            if (!m_alarm) begin
              m_alarm = 1'b1;
              if (exp_report.size() == 0) begin
                exp_report.push_back(lin_verdict(m_since + 1 - m_k, applied ^ rec_u_exp));
                exp_report_due  = cycle + REPORT_LAT;
                exp_report_seen = 1'b0;
              end else if (m_count < 127) begin
                m_count++;
              end
            end else if (m_count < 127) begin
              m_count++;
            end
          end
        end
        m_since++;
      end

      // ---- control strobes take effect at this edge
      if (ctl_if.commit && ctl_if.row_wr) $fatal(1, "bench: row and commit strobes in one cycle");
      if (ctl_if.row_wr) m_staged[ctl_if.row_idx] = ctl_if.row_mask;
      if (debug_on && (ctl_if.row_wr || ctl_if.commit))
        $display(
            "[%0d] row_wr %0d idx %0d mask %h commit %0d k %0d",
            cycle,
            ctl_if.row_wr,
            ctl_if.row_idx,
            ctl_if.row_mask,
            ctl_if.commit,
            ctl_if.commit_k
        );
      if (ctl_if.commit) begin
        counting_flush = 1'b0;  // a commit inside the flush ends that count unfinished
        m_gen++;
        for (int i = 0; i < L; i++) m_rows[i] = m_staged[i];
        m_k = int'(ctl_if.commit_k);
        m_since = 0;
        m_alarm = 1'b0;
        m_count = 0;
        m_count_prev = 0;
        unchecked_run = 0;
        counting_flush = (m_k > 0);
      end
    end
    rst_prev = rst_n;
  end

  // ---------------------------------------------------------------- test tasks
  task automatic apply_reset(int cycles);
    rst_n <= 1'b0;
    $display("[%0d] reset for %0d cycles", cycle + 1, cycles);
    $fflush();
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic run_samples(int count);
    longint target;
    target = n_samples + count;
    while (n_samples < target) @(posedge clk);
  endtask

  task automatic wait_reports();
    while (exp_report.size() > 0) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  task automatic inject(logic [M-1:0] ymask, logic [L-1:0] umask);
    fault_y = ymask;
    fault_u = umask;
    fault_armed = 1'b1;
    while (fault_armed) @(posedge clk);
  endtask

  task automatic expect_report(logic [31:0] word, string what);
    logic [31:0] got;
    if (report_log.size() == 0) $fatal(1, "%s: no LIN_MISMATCH word, expected %h", what, word);
    got = report_log.pop_front();
    if (got !== word) $fatal(1, "%s: LIN_MISMATCH word %h, expected %h", what, got, word);
    $display("%s: LIN_MISMATCH %h", what, got);
  endtask

  task automatic expect_no_report(string what);
    if (report_log.size() != 0) $fatal(1, "%s: unexpected LIN_MISMATCH %h", what, report_log[0]);
  endtask

  // ---------------------------------------------------------------- tests
  // Switches the tap to a fresh automaton of order k under committed rows (order kk, noise in
  // the unused window positions if asked), with no sample near the change.
  task automatic new_block(int k, int kk, bit noise);
    drive_sys = 1'b0;
    repeat (2) @(posedge clk);
    wait_reports();
    make_system(k);
    load_rows(kk, noise);
    drive_sys = 1'b1;
  endtask

  task automatic t_reset_state();
    drive_sys = 1'b1;
    gap_pct   = 30;
    run_samples(200);  // k = 0 after reset: all unchecked, no alarm
    if (n_checked != 0) $fatal(1, "checked records while disarmed");
    strobe_commit(2);  // rows cleared by reset: u' = 0
    run_samples(100);
    apply_reset(3);
    run_samples(100);
    if (ctl_if.armed) $fatal(1, "armed after reset");
  endtask

  task automatic t_lecture_example();
    sample_t smp;
    int order;
    int rec_seen;
    // Rows of the lecture: u1 = y1(0) ^ y4(1) (0x81), u2 = y2(0) ^ y2(1) (0x22), k = 2.
    strobe_row(0, 16'h0081);
    strobe_row(1, 16'h0022);
    strobe_commit(2);
    smp.u = 2'b01;
    smp.y = 4'b0001;  // y(0) = (1,0,0,0), u(0) = (1,0)
    direct_q.push_back(smp);
    smp.u = 2'b00;
    smp.y = 4'b0000;  // y(1) = (0,0,0,0)
    direct_q.push_back(smp);
    rec_seen = 0;
    while (rec_seen < 2) begin
      @(posedge clk);
      if (lin_rec_valid) begin
        rec_seen++;
        if (rec_seen == 1 && lin_rec_checked)
          $fatal(1, "record of y(0) must be unchecked (k-1 = 1)");
        if (rec_seen == 2 && (!lin_rec_checked || lin_rec_mismatch || lin_rec_u !== 2'b01))
          $fatal(
              1,
              "lecture example: record checked/mismatch/u %0d/%0d/%b, expected 1/0/01",
              lin_rec_checked,
              lin_rec_mismatch,
              lin_rec_u
          );
      end
    end
    $display("lecture example: y(0)=(1,0,0,0), y(1)=0 gives lin_rec_u=%b, u(0)=(1,0), checked",
             lin_rec_u);
    repeat (3) @(posedge clk);
    expect_no_report("lecture example");
    // The same window with u(0) = (1,1) applied: u2 mismatches; sample 0, bits 2'b10.
    strobe_commit(2);
    smp.u = 2'b11;
    smp.y = 4'b0001;
    direct_q.push_back(smp);
    smp.u = 2'b00;
    smp.y = 4'b0000;
    direct_q.push_back(smp);
    repeat (6) @(posedge clk);
    wait_reports();
    expect_report(32'h2800_0002, "lecture example with u(0)=(1,1)");
    // The lecture's automaton itself, from random states, with random inputs.
    lecture_system();
    order = min_order();
    if (order != 2) $fatal(1, "bench: lecture automaton order %0d, expected 2", order);
    if (!solve_rows(2, 1'b0)) $fatal(1, "bench: no rows for the lecture automaton");
    $display("bench elimination on the lecture automaton: order 2, rows %h %h", sol_rows[0],
             sol_rows[1]);
    sol_rows[0] = 16'h0081;
    sol_rows[1] = 16'h0022;
    sys_s = 8'($urandom()) & 8'h0F;
    load_rows(2, 1'b1);
    drive_sys = 1'b1;
    run_samples(3000);
    drive_sys = 1'b0;
    wait_reports();
    expect_no_report("lecture automaton, 3000 samples");
    if (n_mismatch != 1) $fatal(1, "mismatches on the healthy lecture automaton");
  endtask

  task automatic t_healthy();
    gap_pct = 20;
    for (int round = 0; round < 3; round++) begin
      for (int k = 1; k <= K_MAX; k++) begin
        new_block(k, k, round > 0);
        run_samples(3000);
        // A larger order reconstructs too: same rows, longer window, committed while samples
        // flow.
        if (k < K_MAX) begin
          for (int i = 0; i < L; i++) strobe_row(i, sol_rows[i]);
          strobe_commit(K_MAX);
          run_samples(1000);
        end
      end
    end
    drive_sys = 1'b0;
    wait_reports();
    expect_no_report("healthy automata");
    if (n_mismatch != 0) $fatal(1, "mismatch on a healthy block");
    $display("healthy: %0d records, %0d checked, 0 mismatches", n_records, n_checked);
  endtask

  task automatic t_fault_latency();
    gap_pct = 0;
    measure_port_lat = 1'b1;
    for (int k = 1; k <= K_MAX; k++) begin
      new_block(k, k, 1'b1);
      run_samples(20);
      for (int f = 0; f < 40; f++) begin
        longint mism_before;
        mism_before = n_mismatch;
        if (f % 2 == 0) inject('0, L'(rnd(1, 2 ** L - 1)));
        else inject(M'(rnd(1, 2 ** M - 1)), '0);
        run_samples(K_MAX + 3);
        if (f % 2 == 0 && n_mismatch == mism_before)
          $fatal(1, "input fault at k=%0d not flagged", k);
      end
      run_samples(10);
    end
    drive_sys = 1'b0;
    measure_port_lat = 1'b0;
    for (int k = 1; k <= K_MAX; k++) begin
      $display("k=%0d: mismatch %0d cycles after the input's sample (%0d records, target k+1=%0d)",
               k, lat_max[k], lat_n[k], k + 1);
      if (lat_n[k] == 0) $fatal(1, "no mismatch measured at k=%0d", k);
      if (lat_max[k] > k + 1 || lat_min[k] != lat_max[k])
        $fatal(1, "latency %0d..%0d at k=%0d, target k+1", lat_min[k], lat_max[k], k);
    end
    if (port_lat_n == 0) $fatal(1, "no input-tap fault measured on the port");
    $display("input-tap faults: lin_rec_mismatch %0d..%0d cycles after the faulted sample (%0d)",
             port_lat_min, port_lat_max, port_lat_n);
  endtask

  // Port-level latency of input-tap faults, from the faulted sample to the next mismatch the
  // DUT shows (samples every cycle, one fault in flight).
  int port_lat_min;
  int port_lat_max;
  int port_lat_n;
  always @(posedge clk) begin : port_latency
    if (measure_port_lat && rst_n && lin_rec_valid && lin_rec_mismatch &&
        fault_cycle_q.size() > 0) begin
      longint lat;
      lat = cycle - fault_cycle_q.pop_front();
      if (lat < port_lat_min) port_lat_min = int'(lat);
      if (lat > port_lat_max) port_lat_max = int'(lat);
      port_lat_n++;
      if (lat > m_k + 1)
        $fatal(
            1, "[%0d] input fault flagged %0d cycles after its sample, k+1=%0d", cycle, lat, m_k + 1
        );
    end
  end

  task automatic t_flush_count();
    int ks[14] = '{1, 2, 3, 4, 4, 3, 2, 1, 3, 1, 4, 2, 0, 3};
    gap_pct = 0;
    new_block(1, 1, 1'b0);  // order 1: the same rows reconstruct at every k
    run_samples(10);
    foreach (ks[i]) begin
      strobe_commit(ks[i]);
      run_samples(K_MAX + 6);
    end
    // Commits closer together than the flush.
    for (int i = 0; i < 20; i++) begin
      strobe_commit(rnd(1, K_MAX));
      repeat (rnd(0, K_MAX)) @(posedge clk);
    end
    strobe_commit(2);
    run_samples(10);
    // With gaps: the flush counts samples, not cycles.
    gap_pct = 60;
    for (int k = 1; k <= K_MAX; k++) begin
      strobe_commit(k);
      run_samples(K_MAX + 6);
    end
    gap_pct = 0;
    strobe_commit(1);
    run_samples(4);
    drive_sys = 1'b0;
    $display("unchecked records after each commit:");
    foreach (flush_log_k[i])
      $display(
          "  k=%0d: %0d unchecked (k-1=%0d)",
          flush_log_k[i],
          flush_log_unchecked[i],
          flush_log_k[i] - 1
      );
    for (int k = 1; k <= K_MAX; k++) begin
      bit seen;
      seen = 1'b0;
      foreach (flush_log_k[i]) if (flush_log_k[i] == k) seen = 1'b1;
      if (!seen) $fatal(1, "no flush measured at k=%0d", k);
    end
    if (n_mismatch != 0) $fatal(1, "mismatch across commits of a healthy block");
  endtask

  task automatic t_first_checked();
    gap_pct = 0;
    for (int k = 1; k <= K_MAX; k++) begin
      int row_i;
      int bit_j;
      logic [L-1:0] bits;
      new_block(k, k, 1'b0);
      drive_sys = 1'b0;
      strobe_commit(k);
      // Input fault in the very first sample of the new configuration: the first checked
      // record catches it, sample index 0.
      fault_u = 2'b01;
      fault_y = '0;
      fault_armed = 1'b1;
      drive_sys = 1'b1;
      run_samples(K_MAX + 4);
      drive_sys = 1'b0;
      wait_reports();
      expect_report({2'b00, 3'd5, 19'd0, 8'h01}, $sformatf("k=%0d fault in the first sample", k));
      // Output fault in the newest sample of the first checked window, on a bit a row uses.
      row_i = -1;
      bit_j = 0;
      for (int i = 0; i < L; i++)
      for (int j = 0; j < M; j++)
      if (row_i < 0 && sol_rows[i][(k-1)*M+j]) begin
        row_i = i;
        bit_j = j;
      end
      if (row_i < 0) $fatal(1, "bench: order-%0d rows do not use position k-1", k);
      for (int i = 0; i < L; i++) bits[i] = sol_rows[i][(k-1)*M+bit_j];
      strobe_commit(k);
      repeat (k - 1) begin
        sample_t smp;
        smp.u = L'($urandom());
        smp.y = sys_out(sys_s, smp.u);
        sys_s = sys_next(sys_s, smp.u);
        direct_q.push_back(smp);
      end
      fault_y = M'(1 << bit_j);
      fault_u = '0;
      fault_armed = 1'b1;
      drive_sys = 1'b1;
      run_samples(K_MAX + 4);
      drive_sys = 1'b0;
      wait_reports();
      expect_report({2'b00, 3'd5, 19'd0, 8'(bits)}, $sformatf(
                    "k=%0d output fault in the first checked sample", k));
    end
  endtask

  task automatic t_gaps();
    gap_pct = 50;
    for (int k = 1; k <= K_MAX; k++) begin
      longint mism_start;
      new_block(k, k, 1'b1);
      mism_start = n_mismatch;
      run_samples(500);
      if (n_mismatch != mism_start) $fatal(1, "mismatch with gaps on a healthy block");
      for (int f = 0; f < 10; f++) begin
        inject(M'($urandom()), L'(rnd(1, 2 ** L - 1)));
        run_samples(K_MAX + 2);
      end
      run_samples(500);
    end
    drive_sys = 1'b0;
    wait_reports();
    if (report_log.size() != K_MAX)
      $fatal(1, "%0d reports, one per commit expected", report_log.size());
  endtask

  task automatic t_disarm();
    gap_pct = 10;
    new_block(2, 2, 1'b0);
    run_samples(20);
    inject('0, 2'b10);
    run_samples(10);
    if (!lin_alarm) $fatal(1, "no alarm after a fault");
    strobe_commit(0);  // disarms, clears the alarm
    run_samples(50);
    for (int f = 0; f < 20; f++) begin
      inject(M'($urandom()), L'($urandom() | 1));
      run_samples(3);
    end
    if (lin_alarm || ctl_if.armed) $fatal(1, "alarm or armed with k=0");
    drive_sys = 1'b0;
    wait_reports();
    if (report_log.size() != 1 || report_log[0][31:27] != 5'b00101 || report_log[0][7:0] != 8'h02)
      $fatal(1, "expected one LIN_MISMATCH with bits 02 from before the disarm");
    $display("fault before disarm: LIN_MISMATCH %h", report_log[0]);
    void'(report_log.pop_front());
  endtask

  task automatic t_alarm_report();
    gap_pct = 0;
    new_block(3, 3, 1'b0);
    run_samples(40);
    // 200 faults after one commit: one verdict, the rest counted up to 127.
    for (int f = 0; f < 200; f++) begin
      inject('0, L'(rnd(1, 2 ** L - 1)));
      run_samples(rnd(0, 3));
    end
    run_samples(10);
    if (ctl_if.mismatch_count != 127)
      $fatal(1, "mismatch count %0d, expected 127", ctl_if.mismatch_count);
    if (!lin_alarm) $fatal(1, "alarm not sticky");
    wait_reports();
    if (report_log.size() != 1)
      $fatal(1, "%0d LIN_MISMATCH words for one commit", report_log.size());
    void'(report_log.pop_front());
    // A new commit clears the alarm and count; the next fault is reported again.
    strobe_commit(3);
    run_samples(100);
    if (lin_alarm || ctl_if.mismatch_count != 0) $fatal(1, "alarm/count not cleared by commit");
    inject('0, 2'b11);
    run_samples(10);
    wait_reports();
    if (report_log.size() != 1) $fatal(1, "no LIN_MISMATCH after the second commit");
    $display("second commit: LIN_MISMATCH %h (sample %0d)", report_log[0], report_log[0][26:8]);
    if (report_log[0][7:0] != 8'h03) $fatal(1, "bits %h, expected 03", report_log[0][7:0]);
    void'(report_log.pop_front());
    // A report still pending at a new commit's first mismatch is kept; that mismatch is
    // counted.
    rep_ready_pct = 0;
    strobe_commit(3);
    run_samples(10);
    inject('0, 2'b01);
    run_samples(10);
    strobe_commit(3);
    run_samples(10);
    inject('0, 2'b10);
    run_samples(10);
    if (!lin_alarm || ctl_if.mismatch_count != 1)
      $fatal(
          1,
          "pending report: alarm %0d count %0d, expected 1 and 1",
          lin_alarm,
          ctl_if.mismatch_count
      );
    run_samples(200);  // records go on while the report waits
    rep_ready_pct = 100;
    drive_sys = 1'b0;
    wait_reports();
    repeat (10) @(posedge clk);
    if (report_log.size() != 1)
      $fatal(1, "%0d reports for two commits with one pending", report_log.size());
    if (report_log[0][7:0] != 8'h01) $fatal(1, "the kept report is not the first one");
    void'(report_log.pop_front());
  endtask

  task automatic t_sample_saturation();
    sample_t smp;
    gap_pct = 0;
    new_block(1, 1, 1'b0);
    drive_sys = 1'b0;
    strobe_commit(1);
    // Exactly 1000 healthy samples, then one with a faulted input: sample index 1000.
    for (int i = 0; i < 1000; i++) begin
      smp.u = L'($urandom());
      smp.y = sys_out(sys_s, smp.u);
      sys_s = sys_next(sys_s, smp.u);
      direct_q.push_back(smp);
    end
    smp.u = L'($urandom());
    smp.y = sys_out(sys_s, smp.u);
    sys_s = sys_next(sys_s, smp.u);
    smp.u ^= 2'b01;
    direct_q.push_back(smp);
    while (direct_q.size() > 0) @(posedge clk);
    repeat (4) @(posedge clk);
    wait_reports();
    expect_report({2'b00, 3'd5, 19'd1000, 8'h01}, "fault in sample 1000");
    strobe_commit(1);
    drive_sys = 1'b1;
    run_samples(SAMPLE_MAX + 100);
    inject('0, 2'b10);
    run_samples(4);
    drive_sys = 1'b0;
    wait_reports();
    expect_report({2'b00, 3'd5, 19'(SAMPLE_MAX), 8'h02}, "sample index saturated");
  endtask

  task automatic t_staged_rows();
    logic [MASK_W-1:0] good[L];
    gap_pct = 0;
    new_block(2, 2, 1'b0);
    good = sol_rows;
    run_samples(50);
    // Staging other rows does not touch the active ones.
    for (int i = 0; i < L; i++) strobe_row(i, MASK_W'($urandom()));
    run_samples(200);
    if (n_mismatch != 0) $fatal(1, "staged rows leaked into the active network");
    // Staged rows are kept across commits.
    for (int i = 0; i < L; i++) strobe_row(i, good[i]);
    strobe_commit(2);
    run_samples(50);
    strobe_commit(3);  // the same staged rows, a longer window
    run_samples(200);
    if (n_mismatch != 0) $fatal(1, "staged rows not kept across commits");
    strobe_row(0, '0);
    strobe_commit(2);  // row 0 now zero: mismatches wherever u1 = 1
    run_samples(200);
    drive_sys = 1'b0;
    wait_reports();
    if (n_mismatch == 0) $fatal(1, "a zero row did not mismatch");
  endtask

  task automatic t_reset_mid();
    gap_pct = 10;
    for (int round = 0; round < 6; round++) begin
      int k;
      k = rnd(1, K_MAX);
      new_block(k, rnd(k, K_MAX), 1'b0);
      rep_ready_pct = (round % 2) ? 0 : 50;
      run_samples(rnd(5, 50));
      inject('0, 2'b01);
      run_samples(rnd(0, 8));
      apply_reset(rnd(1, 3));
      report_log.delete();
      run_samples(50);
      if (ctl_if.armed || lin_alarm || ctl_if.mismatch_count != 0)
        $fatal(1, "reset did not disarm");
      // Reset cleared the staged rows: a commit without staging runs zero rows.
      drive_sys = 1'b0;
      strobe_commit(1);
      drive_sys = 1'b1;
      run_samples(50);
      rep_ready_pct = 100;
      drive_sys = 1'b0;
      wait_reports();
      if (report_log.size() != 1) $fatal(1, "zero rows after reset: expected one LIN_MISMATCH");
      report_log.delete();
    end
  endtask

  task automatic t_random(int samples);
    longint target;
    bit healthy;
    gap_pct = rnd(0, 40);
    rep_ready_pct = rnd(20, 100);
    $display("random: gaps %0d%%, report ready %0d%%", gap_pct, rep_ready_pct);
    target  = n_samples + samples;
    healthy = 1'b0;
    while (n_samples < target) begin
      int k;
      k = rnd(0, K_MAX);
      if (healthy && rnd(0, 1) == 0) begin
        // Same block, commit while samples flow.
        wait_reports();
        for (int i = 0; i < L; i++) strobe_row(i, sol_rows[i]);
        strobe_commit(rnd(order_now, K_MAX));
      end else if (rnd(0, 3) == 0) begin
        drive_sys = 1'b0;
        repeat (2) @(posedge clk);
        wait_reports();
        for (int i = 0; i < L; i++) strobe_row(i, MASK_W'($urandom()));
        strobe_commit(k);
        drive_sys = 1'b1;
        healthy   = 1'b0;
      end else begin
        order_now = (k == 0) ? 1 : k;
        new_block(order_now, (k == 0) ? 0 : rnd(k, K_MAX), rnd(0, 1));
        healthy = (k != 0);
      end
      for (int f = 0; f < rnd(0, 6); f++) begin
        run_samples(rnd(0, 60));
        inject(rnd(0, 1) ? M'($urandom()) : '0, rnd(0, 1) ? L'($urandom()) : '0);
      end
      run_samples(rnd(10, 300));
      if (rnd(0, 15) == 0) begin
        apply_reset(rnd(1, 3));
        healthy = 1'b0;
      end
    end
    drive_sys = 1'b0;
    wait_reports();
  endtask

  // ---------------------------------------------------------------- main
  longint max_cycles;
  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    repeat (max_cycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", max_cycles);
  end

  initial begin
    int count;
    cycle = 0;
    n_kmax = K_MAX;
    n_l = L;
    svc_req = 1'b0;
    rst_n = 1'b0;
    rst_prev = 1'b1;
    seen_reset = 1'b0;
    lin_valid = 1'b0;
    drive_sys = 1'b0;
    fault_armed = 1'b0;
    gap_pct = 0;
    rep_ready_pct = 100;
    n_samples = 0;
    n_probes = 0;
    n_checked = 0;
    n_mismatch = 0;
    n_records = 0;
    reports_seen = 0;
    port_lat_min = 1000;
    port_lat_max = 0;
    port_lat_n = 0;
    for (int k = 0; k <= K_MAX; k++) begin
      lat_min[k] = 1000;
      lat_max[k] = 0;
      lat_n[k]   = 0;
    end
    ctl_pushed = 0;
    ctl_issued = 0;
    sys_n = 1;
    sys_s = '0;
    debug_on = $test$plusargs("debug");
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=<name>");
    if (!$value$plusargs("count=%d", count)) count = 20000;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    case (test_name)
      "reset_state": t_reset_state();
      "lecture_example": t_lecture_example();
      "healthy": t_healthy();
      "fault_latency": t_fault_latency();
      "flush_count": t_flush_count();
      "first_checked": t_first_checked();
      "gaps": t_gaps();
      "disarm": t_disarm();
      "alarm_report": t_alarm_report();
      "sample_saturation": t_sample_saturation();
      "staged_rows": t_staged_rows();
      "reset_mid": t_reset_mid();
      "random": t_random(count);
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    drive_sys = 1'b0;
    repeat (K_MAX + 4) @(posedge clk);
    wait_reports();
    $display("%0d samples, %0d records, %0d checked, %0d mismatching, %0d LIN_MISMATCH words",
             n_samples, n_records, n_checked, n_mismatch, reports_seen);
    $display("%0d same-cycle independence probes", n_probes);
    $display("TEST PASSED %s", test_name);
    $finish;
  end
endmodule

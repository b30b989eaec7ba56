// tb_lin_chk: unit bench of lin_chk. A GF(2) linear automaton s(t+1)=As+Bu, y=Cs+Du drives the
// tap; the bench derives the reconstruction rows by its own GF(2) elimination and checks records,
// alarm, count, commit handshake, self-test, readback and LIN_MISMATCH words (doc/spec.rst,
// "lin_chk"). Worked example: D. V. Speransky, "Lectures on the Theory of Experiments with Finite
// Automata", lecture "Linear automata essentially without information loss".
module tb_lin_chk #(
    parameter int M = 4,
    parameter int L = 2,
    parameter int K_MAX = 4
);
  import tb_unit_pkg::*;

  localparam int MASK_W = M * K_MAX;
  localparam logic [L-1:0] TOP_BIT = L'(1) << (L - 1);  // the highest input bit
  localparam int MAX_N = 8;  // largest state size of the bench's automata
  localparam int SAMPLE_MAX = 2 ** 18 - 1;  // the verdict's sample field saturates here
  localparam int COUNT_MAX = 2 ** 6 - 1;  // the mismatch count saturates here
  localparam int WATCHDOG_CYC = 2_000_000;

  bit debug_on;
  int m_k_of_rec;
  int order_now;
  int rec_gen;
  int m_gen;
  bit measure_port_lat;

  // ---------------------------------------------------------------- clock, reset, DUT
  tb_clk_rst_if #(.WATCHDOG_CYC(WATCHDOG_CYC)) cr ();
  logic clk;
  logic rst_n;
  assign clk   = cr.clk;
  assign rst_n = cr.rst_n;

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
      .L(L),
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

  int   rep_ready_pct;
  logic rep_ready;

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
      if (^(cols[r] & sol) != targets[r])
        fatal_error($sformatf("bench elimination produced a wrong row"));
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
    // Noise on the delayed output, removed by the rows through y_M (with no spare output,
    // M = L, the outputs stay clean).
    if (L < M) begin
      c0[L-1][k-1] = 1'b1;
      c0[M-1][k-1] = 1'b1;
    end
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
    if (order != k)
      fatal_error($sformatf("bench: constructed automaton has order %0d, not %0d", order, k));
    $display("order %0d: %s automaton after %0d tries (n=%0d)", k,
             (tries > 3000) ? "constructed" : "random", tries, sys_n);
    if (!solve_rows(k, 1'b1)) fatal_error($sformatf("bench: no rows at order %0d", k));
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
  int n_samples;
  int fault_cycle_q[$];  // cycles of samples with an input-tap fault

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
        if (measure_port_lat && fault_u != 0) fault_cycle_q.push_back(cycle_now + 1);
        u = u ^ fault_u;
        fault_armed = 1'b0;
      end
    end
    lin_valid <= v;
    lin_u <= u;
    lin_y <= y;
    if (v) n_samples++;
  end

  // The lin_rec outputs, lin_alarm and the report come from registers: between the edges,
  // change the tap, the commit request and rep.ready and look again.
  int n_probes;
  always @(posedge clk) begin : comb_probe
    logic [L+36:0] before_flip;
    logic keep_valid;
    logic [L-1:0] keep_u;
    logic [M-1:0] keep_y;
    logic keep_commit;
    logic keep_ready;
    if (rst_n) begin
      #2;
      before_flip = {
        lin_rec_valid,
        lin_rec_u,
        lin_rec_checked,
        lin_rec_mismatch,
        lin_alarm,
        rep_if.valid,
        rep_if.data
      };
      keep_valid = lin_valid;
      keep_u = lin_u;
      keep_y = lin_y;
      keep_commit = ctl_if.commit;
      keep_ready = rep_ready;
      lin_valid = !keep_valid;
      lin_u = ~keep_u;
      lin_y = ~keep_y;
      ctl_if.commit = !keep_commit;
      rep_ready = !keep_ready;
      #1;
      if (before_flip !== {lin_rec_valid, lin_rec_u, lin_rec_checked, lin_rec_mismatch, lin_alarm,
                           rep_if.valid, rep_if.data})
        error("a lin_rec output, lin_alarm or the report follows the tap, commit or rep.ready");
      lin_valid = keep_valid;
      lin_u = keep_u;
      lin_y = keep_y;
      ctl_if.commit = keep_commit;
      rep_ready = keep_ready;
      n_probes++;
    end
  end

  // ---------------------------------------------------------------- control and result side
  assign rep_if.ready = rep_ready;
  always @(posedge clk) rep_ready <= (rnd(0, 99) < rep_ready_pct);

  // The row READ names, a new one every cycle: the readback is checked in every cycle.
  always @(posedge clk) ctl_if.rd_row <= 3'(rnd(0, L - 1));

  // One control request at a time, in order, as cmd_rx sends them: a row strobe, a self-test
  // strobe, or a commit request held with its k until commit_ack. After an acknowledge the next
  // commit request waits one cycle (cmd_rx drops commit for at least a cycle).
  localparam logic [1:0] REQ_ROW = 2'd0;
  localparam logic [1:0] REQ_COMMIT = 2'd1;
  localparam logic [1:0] REQ_INJ = 2'd2;
  typedef struct packed {
    logic [1:0] kind;
    logic [2:0] row;
    logic [MASK_W-1:0] mask;
    logic [3:0] k;
    logic [L-1:0] bits;
    int start_at;  // not visible before this cycle
  } ctl_req_t;
  ctl_req_t ctl_q[$];
  int ctl_pushed;
  int ctl_done;  // requests whose edge has passed
  bit commit_on;
  bit after_ack;
  int commit_rise_cycle;
  int commit_wait_max;

  always @(posedge clk) begin : ctl_driver
    ctl_req_t req;
    ctl_if.row_wr   <= 1'b0;
    ctl_if.inj_arm  <= 1'b0;
    ctl_if.row_idx  <= 3'($urandom());
    ctl_if.row_mask <= MASK_W'($urandom());
    ctl_if.inj_bits <= L'($urandom());
    if (!rst_n) begin
      ctl_if.commit   <= 1'b0;
      ctl_if.commit_k <= 4'($urandom());
      commit_on = 1'b0;
      after_ack = 1'b0;
      ctl_q.delete();
      ctl_done = ctl_pushed;
    end else begin
      if (ctl_if.row_wr || ctl_if.inj_arm) ctl_done++;
      if (commit_on) begin
        if (ctl_if.commit_ack) begin
          commit_on = 1'b0;
          after_ack = 1'b1;
          ctl_done++;
          if (cycle_now - commit_rise_cycle > commit_wait_max)
            commit_wait_max = cycle_now - commit_rise_cycle;
          ctl_if.commit   <= 1'b0;
          ctl_if.commit_k <= 4'($urandom());
          // A row or self-test strobe queued behind the commit goes out in the next cycle.
          if (ctl_q.size() > 0 && ctl_q[0].kind != REQ_COMMIT && cycle_now + 1 >= ctl_q[0].start_at)
          begin
            req = ctl_q.pop_front();
            ctl_if.row_wr   <= (req.kind == REQ_ROW);
            ctl_if.inj_arm  <= (req.kind == REQ_INJ);
            ctl_if.row_idx  <= req.row;
            ctl_if.row_mask <= req.mask;
            ctl_if.inj_bits <= req.bits;
          end
        end
      end else begin
        ctl_if.commit_k <= 4'($urandom());
        if (ctl_q.size() > 0 && cycle_now + 1 >= ctl_q[0].start_at &&
            !(after_ack && ctl_q[0].kind == REQ_COMMIT)) begin
          req = ctl_q.pop_front();
          case (req.kind)
            REQ_ROW: begin
              ctl_if.row_wr   <= 1'b1;
              ctl_if.row_idx  <= req.row;
              ctl_if.row_mask <= req.mask;
            end
            REQ_INJ: begin
              ctl_if.inj_arm  <= 1'b1;
              ctl_if.inj_bits <= req.bits;
            end
            default: begin
              ctl_if.commit   <= 1'b1;
              ctl_if.commit_k <= req.k;
              commit_on = 1'b1;
              commit_rise_cycle = cycle_now + 1;
            end
          endcase
        end
        after_ack = 1'b0;
      end
    end
  end

  function automatic ctl_req_t new_req(logic [1:0] kind);
    ctl_req_t req;
    req = '0;
    req.kind = kind;
    req.start_at = 0;
    return req;
  endfunction

  // Queues a request; returns its number.
  function automatic int push_req(ctl_req_t req);
    ctl_q.push_back(req);
    ctl_pushed++;
    return ctl_pushed;
  endfunction

  // Returns at the edge where request number id takes effect.
  task automatic wait_req(int id);
    while (ctl_done < id) @(posedge clk);
  endtask

  task automatic strobe_row(int row, logic [MASK_W-1:0] mask);
    ctl_req_t req;
    req = new_req(REQ_ROW);
    req.row = 3'(row);
    req.mask = mask;
    wait_req(push_req(req));
  endtask

  // A commit request; blocks until lin_chk has acknowledged it.
  task automatic strobe_commit(int k);
    wait_req(request_commit(k));
  endtask

  function automatic int request_commit(int k, int start_at = 0);
    ctl_req_t req;
    req = new_req(REQ_COMMIT);
    req.k = 4'(k);
    req.start_at = start_at;
    return push_req(req);
  endfunction

  task automatic strobe_inj(logic [L-1:0] bits);
    wait_req(request_inj(bits));
  endtask

  function automatic int request_inj(logic [L-1:0] bits);
    ctl_req_t req;
    req = new_req(REQ_INJ);
    req.bits = bits;
    return push_req(req);
  endfunction

  task automatic wait_ctl();
    wait_req(ctl_pushed);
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
    int cyc;
  } hist_t;
  hist_t hist[$];  // the last K_MAX samples, newest last
  logic [MASK_W-1:0] m_staged[L];
  logic [MASK_W-1:0] m_rows[L];
  int m_k;
  int m_since;  // samples taken since the last commit
  bit m_alarm;
  int m_count;
  int m_count_prev;
  bit m_rep_pending;  // a LIN_MISMATCH word is held
  logic [31:0] m_rep_word;
  bit m_inj_armed;
  logic [L-1:0] m_inj_bits;
  bit rec_due;  // a record is due in this cycle
  logic [L-1:0] rec_u_exp;
  bit rec_checked_exp;
  bit rec_mismatch_exp;
  int rec_u_cycle;  // cycle of the sample whose input the due record reconstructs
  logic rst_prev;
  bit seen_reset;

  // Statistics for the report.
  int n_checked;
  int n_mismatch;
  int n_records;
  int n_injected;
  int n_inj_reported;
  int n_inj_counted;
  int n_commit_waits;
  int n_first_in_commit;
  int unchecked_run;  // unchecked records since the last commit, before the first checked one
  bit counting_flush;
  int flush_log_k[$];
  int flush_log_unchecked[$];
  int lat_max[K_MAX+1];
  int lat_min[K_MAX+1];
  int lat_n[K_MAX+1];
  int reports_seen;
  logic [31:0] report_log[$];

  // The LIN_MISMATCH verdict as the specification draws it ("Result words").
  function automatic logic [31:0] lin_word(bit injected, int sample, logic [L-1:0] bits);
    int sat;
    sat = (sample > SAMPLE_MAX) ? SAMPLE_MAX : sample;
    return {2'b00, 3'd5, injected, 18'(sat), 8'(bits)};
  endfunction

  // Window positions d >= k of a committed row are not used and read 0.
  function automatic logic [MASK_W-1:0] k_mask(int k);
    logic [MASK_W-1:0] mask;
    mask = '0;
    for (int d = 0; d < K_MAX; d++) if (d < k) mask[d*M+:M] = '1;
    return mask;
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
    m_rep_pending = 1'b0;
    m_inj_armed = 1'b0;
    m_inj_bits = '0;
    rec_due = 1'b0;
    counting_flush = 1'b0;
    m_gen++;
  endfunction

  // Ends the count of unchecked records after a commit at its first checked record.
  function automatic void finish_flush_count();
    if (counting_flush) begin
      flush_log_k.push_back(m_k);
      flush_log_unchecked.push_back(unchecked_run);
      if (unchecked_run != m_k - 1)
        error($sformatf(
              "%0d unchecked records after the commit of k=%0d, spec: k-1", unchecked_run, m_k));
      counting_flush = 1'b0;
    end
  endfunction

  always @(posedge clk) begin : monitor
    bit rep_held;
    bit first_mis;
    bit exp_ack;
    if (!rst_n) begin
      if (seen_reset && !rst_prev) begin
        if (lin_rec_valid || lin_alarm || rep_if.valid || ctl_if.armed || ctl_if.alarm
            || ctl_if.mismatch_count != 0 || ctl_if.inj_armed || ctl_if.order_k != 0)
          error("in reset: record, alarm, armed, count, injection or report not cleared");
      end
      seen_reset = 1'b1;
      model_reset();
    end else if (seen_reset) begin
      // ---- the record of the previous cycle's sample
      if (!rst_prev) rec_due = 1'b0;  // a sample in the last reset cycle has no record
      void'(check_known(
          {lin_rec_valid, lin_alarm, rep_if.valid, ctl_if.commit_ack}, "control output"
      ));
      if (lin_rec_valid !== rec_due)
        error($sformatf(
              "lin_rec_valid %0d, expected %0d (one record per sample, next cycle)",
              lin_rec_valid,
              rec_due
              ));
      if (rec_due) begin
        n_records++;
        if (lin_rec_checked !== rec_checked_exp || lin_rec_mismatch !== rec_mismatch_exp)
          error($sformatf(
                "record checked/mismatch %0d/%0d, expected %0d/%0d (k=%0d, since=%0d)",
                lin_rec_checked,
                lin_rec_mismatch,
                rec_checked_exp,
                rec_mismatch_exp,
                m_k_of_rec,
                m_since
                ));
        if (rec_checked_exp) void'(check_eq(lin_rec_u, rec_u_exp, "lin_rec_u"));
        if (rec_checked_exp) begin
          n_checked++;
          if (rec_gen == m_gen) finish_flush_count();
        end else if (counting_flush && rec_gen == m_gen) begin
          unchecked_run++;
        end
        if (rec_mismatch_exp) begin
          int lat;
          n_mismatch++;
          lat = cycle_now - rec_u_cycle;
          if (lat < lat_min[m_k_of_rec]) lat_min[m_k_of_rec] = lat;
          if (lat > lat_max[m_k_of_rec]) lat_max[m_k_of_rec] = lat;
          lat_n[m_k_of_rec]++;
        end
      end
      if (lin_alarm !== m_alarm || ctl_if.alarm !== m_alarm)
        error($sformatf(
              "lin_alarm %0d / ctl.alarm %0d, expected %0d", lin_alarm, ctl_if.alarm, m_alarm));
      if (ctl_if.armed !== (m_k != 0))
        error($sformatf("armed %0d, expected %0d", ctl_if.armed, m_k != 0));
      // The count may follow its record by one cycle.
      if (ctl_if.mismatch_count != 6'(m_count) && ctl_if.mismatch_count != 6'(m_count_prev))
        error($sformatf("mismatch_count %0d, expected %0d", ctl_if.mismatch_count, m_count));
      m_count_prev = m_count;

      // ---- readback: the rows in host layout, k and the armed injection
      void'(check_eq(ctl_if.order_k, 64'(m_k), "order_k"));
      void'(check_eq(ctl_if.inj_armed, m_inj_armed, "inj_armed"));
      if (m_inj_armed) void'(check_eq(ctl_if.inj_pending_bits, m_inj_bits, "inj_pending_bits"));
      if (int'(ctl_if.rd_row) < L) begin
        void'(check_eq(ctl_if.rd_staged_mask, m_staged[ctl_if.rd_row], "rd_staged_mask"));
        void'(check_eq(
            ctl_if.rd_active_mask, m_rows[ctl_if.rd_row] & k_mask(m_k), "rd_active_mask"
        ));
      end

      // ---- report stream: the held word is valid from the cycle of its record until taken
      rep_held = m_rep_pending;
      if (rep_if.valid !== m_rep_pending)
        error($sformatf("rep.valid %0d, expected %0d", rep_if.valid, m_rep_pending));
      if (rep_if.valid && m_rep_pending) begin
        void'(check_eq(rep_if.data, m_rep_word, "LIN_MISMATCH word"));
        if (rep_if.ready) begin
          report_log.push_back(rep_if.data);
          reports_seen++;
          m_rep_pending = 1'b0;
        end
      end

      // ---- this cycle's sample, under the configuration before this edge's commit
      rec_due   = 1'b0;
      first_mis = 1'b0;
      if (lin_valid) begin
        hist_t h;
        bit injected;
        h.u   = lin_u;
        h.y   = lin_y;
        h.cyc = cycle_now;
        hist.push_back(h);
        if (hist.size() > K_MAX) void'(hist.pop_front());
        rec_due = 1'b1;
        rec_checked_exp = (m_k >= 1) && (m_since + 1 >= m_k);
        rec_mismatch_exp = 1'b0;
        m_k_of_rec = m_k;
        rec_gen = m_gen;
        injected = 1'b0;
        if (rec_checked_exp) begin
          logic [MASK_W-1:0] window;
          logic [L-1:0] applied;
          window = '0;
          for (int d = 0; d < m_k; d++)
          for (int j = 0; j < M; j++) window[d*M+j] = hist[hist.size()-m_k+d].y[j];
          for (int i = 0; i < L; i++) rec_u_exp[i] = ^(m_rows[i] & window);
          // The armed self-test inverts its bits in the first checked record after arming.
          if (m_inj_armed) begin
            rec_u_exp = rec_u_exp ^ m_inj_bits;
            injected = 1'b1;
            m_inj_armed = 1'b0;
            m_inj_bits = '0;
            n_injected++;
          end
          applied = hist[hist.size()-m_k].u;
          rec_u_cycle = hist[hist.size()-m_k].cyc;
          rec_mismatch_exp = (rec_u_exp != applied);
          if (debug_on && rec_mismatch_exp)
            $display(
                "[%0d] model mismatch: k=%0d since=%0d window=%h u'=%b u=%b injected=%0d",
                cycle_now,
                m_k,
                m_since,
                window,
                rec_u_exp,
                applied,
                injected
            );
          if (rec_mismatch_exp) begin
            if (!m_alarm) begin
              m_alarm   = 1'b1;
              first_mis = 1'b1;
              if (m_rep_pending) error("model: a first mismatch while a report is held");
              m_rep_pending = 1'b1;
              m_rep_word = lin_word(injected, m_since + 1 - m_k, applied ^ rec_u_exp);
              if (injected) n_inj_reported++;
            end else begin
              if (m_count < COUNT_MAX) m_count++;
              if (injected) n_inj_counted++;
            end
          end
        end
        m_since++;
      end

      // ---- the commit: acknowledged in the first cycle of the request with no report held
      // and no first mismatch in the cycle's sample
      if (ctl_if.commit) begin
        exp_ack = !rep_held && !first_mis;
        if (first_mis) n_first_in_commit++;
        if (!exp_ack) n_commit_waits++;
        if (ctl_if.commit_ack !== exp_ack)
          error($sformatf(
                "commit_ack %0d, expected %0d (report held %0d, first mismatch in the cycle %0d)",
                ctl_if.commit_ack,
                exp_ack,
                rep_held,
                first_mis
                ));
      end
      if (ctl_if.commit && ctl_if.commit_ack) begin
        counting_flush = 1'b0;  // a commit inside the flush ends that count unfinished
        m_gen++;
        for (int i = 0; i < L; i++) m_rows[i] = m_staged[i];
        m_k = int'(ctl_if.commit_k);
        m_since = 0;
        m_alarm = 1'b0;
        m_count = 0;
        m_count_prev = 0;
        m_inj_armed = 1'b0;
        m_inj_bits = '0;
        unchecked_run = 0;
        counting_flush = (m_k > 0);
      end
      // ---- strobes take effect at this edge
      if (ctl_if.row_wr) m_staged[ctl_if.row_idx] = ctl_if.row_mask;
      if (ctl_if.inj_arm) begin
        if (ctl_if.commit) error("bench: self-test strobe during a commit request");
        m_inj_armed = 1'b1;
        m_inj_bits  = ctl_if.inj_bits;
      end
      if (debug_on && (ctl_if.row_wr || ctl_if.commit || ctl_if.inj_arm))
        $display(
            "[%0d] row_wr %0d idx %0d mask %h commit %0d/%0d k %0d inj_arm %0d bits %b",
            cycle_now,
            ctl_if.row_wr,
            ctl_if.row_idx,
            ctl_if.row_mask,
            ctl_if.commit,
            ctl_if.commit_ack,
            ctl_if.commit_k,
            ctl_if.inj_arm,
            ctl_if.inj_bits
        );
    end
    rst_prev = rst_n;
  end

  // ---------------------------------------------------------------- test tasks
  task automatic apply_reset(int cycles);
    $display("[%0d] reset for %0d cycles", cycle_now + 1, cycles);
    $fflush();
    cr.reset(cycles);
    @(posedge clk);
  endtask

  task automatic run_samples(int count);
    int target;
    target = n_samples + count;
    while (n_samples < target) @(posedge clk);
  endtask

  task automatic wait_reports();
    while (m_rep_pending) @(posedge clk);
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
    if (report_log.size() == 0) begin
      error($sformatf("%s: no LIN_MISMATCH word, expected %h", what, word));
      return;
    end
    got = report_log.pop_front();
    void'(check_eq(got, word, what));
    $display("%s: LIN_MISMATCH %h", what, got);
  endtask

  task automatic expect_no_report(string what);
    if (!check(report_log.size() == 0, $sformatf("%s: unexpected LIN_MISMATCH", what)))
      $display("  %h", report_log[0]);
    report_log.delete();
  endtask

  // Samples of the automaton for direct_q, the input of sample fault_at shown XOR fault_u.
  task automatic queue_samples(int count, int fault_at, logic [L-1:0] fault_u_mask);
    sample_t smp;
    for (int i = 0; i < count; i++) begin
      smp.u = L'($urandom());
      smp.y = sys_out(sys_s, smp.u);
      sys_s = sys_next(sys_s, smp.u);
      if (i == fault_at) smp.u ^= fault_u_mask;
      direct_q.push_back(smp);
    end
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
    if (n_checked != 0) fatal_error($sformatf("checked records while disarmed"));
    strobe_commit(2);  // rows cleared by reset: u' = 0
    run_samples(100);
    apply_reset(3);
    run_samples(100);
    if (ctl_if.armed) fatal_error($sformatf("armed after reset"));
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
          fatal_error($sformatf("record of y(0) must be unchecked (k-1 = 1)"));
        if (rec_seen == 2 && (!lin_rec_checked || lin_rec_mismatch || lin_rec_u !== 2'b01))
          fatal_error($sformatf(
                      "lecture example: record checked/mismatch/u %0d/%0d/%b, expected 1/0/01",
                      lin_rec_checked,
                      lin_rec_mismatch,
                      lin_rec_u
                      ));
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
    if (order != 2) fatal_error($sformatf("bench: lecture automaton order %0d, expected 2", order));
    if (!solve_rows(2, 1'b0)) fatal_error($sformatf("bench: no rows for the lecture automaton"));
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
    if (n_mismatch != 1) fatal_error($sformatf("mismatches on the healthy lecture automaton"));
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
    if (n_mismatch != 0) fatal_error($sformatf("mismatch on a healthy block"));
    $display("healthy: %0d records, %0d checked, 0 mismatches", n_records, n_checked);
  endtask

  task automatic t_fault_latency();
    gap_pct = 0;
    measure_port_lat = 1'b1;
    for (int k = 1; k <= K_MAX; k++) begin
      new_block(k, k, 1'b1);
      run_samples(20);
      for (int f = 0; f < 40; f++) begin
        int mism_before;
        mism_before = n_mismatch;
        if (f % 2 == 0) inject('0, L'(rnd(1, 2 ** L - 1)));
        else inject(M'(rnd(1, 2 ** M - 1)), '0);
        run_samples(K_MAX + 3);
        if (f % 2 == 0 && n_mismatch == mism_before)
          fatal_error($sformatf("input fault at k=%0d not flagged", k));
      end
      run_samples(10);
    end
    drive_sys = 1'b0;
    measure_port_lat = 1'b0;
    for (int k = 1; k <= K_MAX; k++) begin
      $display("k=%0d: mismatch %0d cycles after the input's sample (%0d records, target k+1=%0d)",
               k, lat_max[k], lat_n[k], k + 1);
      if (lat_n[k] == 0) fatal_error($sformatf("no mismatch measured at k=%0d", k));
      if (lat_max[k] > k + 1 || lat_min[k] != lat_max[k])
        fatal_error($sformatf("latency %0d..%0d at k=%0d, target k+1", lat_min[k], lat_max[k], k));
    end
    if (port_lat_n == 0) fatal_error($sformatf("no input-tap fault measured on the port"));
    $display("input-tap faults: lin_rec_mismatch %0d..%0d cycles after the faulted sample (%0d)",
             port_lat_min, port_lat_max, port_lat_n);
  endtask

  // Port-level latency of input-tap faults, from the faulted sample to the next mismatch the
  // DUT shows (samples every cycle_now, one fault in flight).
  int port_lat_min;
  int port_lat_max;
  int port_lat_n;
  always @(posedge clk) begin : port_latency
    if (measure_port_lat && rst_n && lin_rec_valid && lin_rec_mismatch &&
        fault_cycle_q.size() > 0) begin
      int lat;
      lat = cycle_now - fault_cycle_q.pop_front();
      if (lat < port_lat_min) port_lat_min = int'(lat);
      if (lat > port_lat_max) port_lat_max = int'(lat);
      port_lat_n++;
      if (lat > m_k + 1)
        fatal_error($sformatf(
                    "input fault flagged %0d cycles after its sample, k+1=%0d", lat, m_k + 1));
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
      if (!seen) fatal_error($sformatf("no flush measured at k=%0d", k));
    end
    if (n_mismatch != 0) fatal_error($sformatf("mismatch across commits of a healthy block"));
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
      expect_report(lin_word(0, 0, 2'b01), $sformatf("k=%0d fault in the first sample", k));
      // Output fault in the newest sample of the first checked window, on a bit a row uses.
      row_i = -1;
      bit_j = 0;
      for (int i = 0; i < L; i++)
      for (int j = 0; j < M; j++)
      if (row_i < 0 && sol_rows[i][(k-1)*M+j]) begin
        row_i = i;
        bit_j = j;
      end
      if (row_i < 0) fatal_error($sformatf("bench: order-%0d rows do not use position k-1", k));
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
      expect_report(lin_word(0, 0, bits), $sformatf(
                    "k=%0d output fault in the first checked sample", k));
    end
  endtask

  task automatic t_gaps();
    gap_pct = 50;
    for (int k = 1; k <= K_MAX; k++) begin
      int mism_start;
      new_block(k, k, 1'b1);
      mism_start = n_mismatch;
      run_samples(500);
      if (n_mismatch != mism_start) fatal_error($sformatf("mismatch with gaps on a healthy block"));
      for (int f = 0; f < 10; f++) begin
        inject(M'($urandom()), L'(rnd(1, 2 ** L - 1)));
        run_samples(K_MAX + 2);
      end
      run_samples(500);
    end
    drive_sys = 1'b0;
    wait_reports();
    if (report_log.size() != K_MAX)
      fatal_error($sformatf("%0d reports, one per commit expected", report_log.size()));
  endtask

  task automatic t_disarm();
    gap_pct = 10;
    new_block(2, 2, 1'b0);
    run_samples(20);
    inject('0, 2'b10);
    run_samples(10);
    if (!lin_alarm) fatal_error($sformatf("no alarm after a fault"));
    strobe_commit(0);  // disarms, clears the alarm
    run_samples(50);
    for (int f = 0; f < 20; f++) begin
      inject(M'($urandom()), L'($urandom() | 1));
      run_samples(3);
    end
    if (lin_alarm || ctl_if.armed) fatal_error($sformatf("alarm or armed with k=0"));
    drive_sys = 1'b0;
    wait_reports();
    if (report_log.size() != 1 || report_log[0][31:27] != 5'b00101 || report_log[0][7:0] != 8'h02)
      fatal_error($sformatf("expected one LIN_MISMATCH with bits 02 from before the disarm"));
    $display("fault before disarm: LIN_MISMATCH %h", report_log[0]);
    void'(report_log.pop_front());
  endtask

  task automatic t_alarm_report();
    gap_pct = 0;
    new_block(3, 3, 1'b0);
    run_samples(40);
    // 200 faults after one commit: one verdict, the rest counted up to the 6-bit maximum.
    for (int f = 0; f < 200; f++) begin
      inject('0, L'(rnd(1, 2 ** L - 1)));
      run_samples(rnd(0, 3));
    end
    run_samples(10);
    void'(check_eq(ctl_if.mismatch_count, COUNT_MAX, "saturated mismatch count"));
    if (!lin_alarm) fatal_error($sformatf("alarm not sticky"));
    wait_reports();
    if (report_log.size() != 1)
      fatal_error($sformatf("%0d LIN_MISMATCH words for one commit", report_log.size()));
    void'(report_log.pop_front());
    // A new commit clears the alarm and count; the next fault is reported again.
    strobe_commit(3);
    run_samples(100);
    if (lin_alarm || ctl_if.mismatch_count != 0)
      fatal_error($sformatf("alarm/count not cleared by commit"));
    inject('0, 2'b11);
    run_samples(10);
    wait_reports();
    if (report_log.size() != 1) fatal_error($sformatf("no LIN_MISMATCH after the second commit"));
    $display("second commit: LIN_MISMATCH %h (sample %0d)", report_log[0], report_log[0][25:8]);
    if (report_log[0][7:0] != 8'h03)
      fatal_error($sformatf("bits %h, expected 03", report_log[0][7:0]));
    void'(report_log.pop_front());
    // A report held by res at a new commit request: the commit waits until it is taken (the
    // monitor checks commit_ack in every cycle), and mismatches meanwhile are the old
    // configuration's, counted.
    rep_ready_pct = 0;
    strobe_commit(3);
    run_samples(10);
    inject('0, 2'b01);
    run_samples(10);
    void'(request_commit(3));
    run_samples(10);
    inject('0, 2'b10);
    run_samples(10);
    if (!lin_alarm || ctl_if.mismatch_count != 1 || !ctl_if.commit)
      error($sformatf(
            "held report: alarm %0d count %0d commit %0d, expected 1, 1, 1",
            lin_alarm,
            ctl_if.mismatch_count,
            ctl_if.commit
            ));
    run_samples(200);  // records go on while the report and the commit wait
    rep_ready_pct = 100;
    wait_ctl();
    drive_sys = 1'b0;
    wait_reports();
    repeat (10) @(posedge clk);
    if (report_log.size() != 1)
      fatal_error($sformatf("%0d reports for two commits with one held", report_log.size()));
    if (report_log[0][7:0] != 8'h01) fatal_error($sformatf("the held report is not the first one"));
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
    smp.u ^= L'(1);
    direct_q.push_back(smp);
    while (direct_q.size() > 0) @(posedge clk);
    repeat (4) @(posedge clk);
    wait_reports();
    expect_report(lin_word(0, 1000, L'(1)), "fault in sample 1000");
    strobe_commit(1);
    drive_sys = 1'b1;
    run_samples(SAMPLE_MAX + 100);
    inject('0, TOP_BIT);
    run_samples(4);
    drive_sys = 1'b0;
    wait_reports();
    expect_report(lin_word(0, SAMPLE_MAX, TOP_BIT), "sample index saturated");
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
    if (n_mismatch != 0) fatal_error($sformatf("staged rows leaked into the active network"));
    // Staged rows are kept across commits.
    for (int i = 0; i < L; i++) strobe_row(i, good[i]);
    strobe_commit(2);
    run_samples(50);
    strobe_commit(3);  // the same staged rows, a longer window
    run_samples(200);
    if (n_mismatch != 0) fatal_error($sformatf("staged rows not kept across commits"));
    strobe_row(0, '0);
    strobe_commit(2);  // row 0 now zero: mismatches wherever u1 = 1
    run_samples(200);
    drive_sys = 1'b0;
    wait_reports();
    if (n_mismatch == 0) fatal_error($sformatf("a zero row did not mismatch"));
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
        fatal_error($sformatf("reset did not disarm"));
      // Reset cleared the staged rows: a commit without staging runs zero rows.
      drive_sys = 1'b0;
      strobe_commit(1);
      drive_sys = 1'b1;
      run_samples(50);
      rep_ready_pct = 100;
      drive_sys = 1'b0;
      wait_reports();
      if (report_log.size() != 1)
        fatal_error($sformatf("zero rows after reset: expected one LIN_MISMATCH"));
      report_log.delete();
    end
  endtask

  task automatic t_random(int samples);
    int target;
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

  // ---------------------------------------------------------------- tests of the release features
  // The commit wait: no commit while a report is held; a first mismatch in the cycle of the
  // request is the old configuration's and the commit waits for its verdict to be taken. The
  // monitor checks commit_ack against the model in every cycle of every request.
  task automatic t_commit_wait();
    int e;
    gap_pct = 0;
    new_block(2, 2, 1'b0);
    run_samples(20);
    // Report held by res across a commit request.
    rep_ready_pct = 0;
    inject('0, 2'b01);
    run_samples(5);
    void'(check(rep_if.valid && lin_alarm, "no report held after a fault"));
    void'(request_commit(3));
    run_samples(60);
    void'(check(ctl_if.commit && m_k == 2, "commit taken while a report is held"));
    inject('0, 2'b10);
    run_samples(5);
    rep_ready_pct = 100;
    wait_ctl();
    void'(check(m_k == 3 && !lin_alarm, "commit not taken after the report"));
    wait_reports();
    expect_report(lin_word(0, report_log.size() > 0 ? int'(report_log[0][25:8]) : 0, 2'b01),
                  "report held across the commit request");
    // A first mismatch at every offset from -2 to +2 cycles of the first cycle of the request,
    // at every k, res ready at once or late.
    for (int k = 1; k <= K_MAX; k++) begin
      new_block(k, k, 1'b0);  // an automaton of order k, its rows staged
      for (int offset = -2; offset <= 2; offset++) begin
        for (int late = 0; late < 2; late++) begin
          int fault_at;
          drive_sys = 1'b0;
          repeat (K_MAX + 2) @(posedge clk);
          wait_reports();
          report_log.delete();
          strobe_commit(k);
          rep_ready_pct = late ? 0 : 100;
          // Queued between the edges, the tap shows sample i in cycle e+1+i; a fault on the
          // input of sample fault_at is flagged on the record of sample fault_at+k-1.
          @(negedge clk);
          fault_at = K_MAX + 3;
          e = cycle_now;
          queue_samples(fault_at + k + 12, fault_at, 2'b01);
          void'(request_commit(k, e + 1 + fault_at + k - 1 + offset));
          repeat (fault_at + k + 6) @(posedge clk);
          if (late) begin
            repeat (7) @(posedge clk);
            rep_ready_pct = 100;
          end
          wait_ctl();
          while (direct_q.size() > 0) @(posedge clk);
          repeat (K_MAX + 2) @(posedge clk);
          wait_reports();
          // A request from the cycle of the first mismatch on waits for its verdict, so the
          // fault is always reported; an earlier commit may flush it (the model has the rest).
          if (offset >= 0)
            void'(check(
                report_log.size() == 1,
                $sformatf(
                    "k=%0d offset %0d: %0d LIN_MISMATCH words for one fault",
                    k,
                    offset,
                    report_log.size())
            ));
          report_log.delete();
        end
      end
    end
    $display("commit requests that waited: %0d cycles; first mismatch in a request cycle: %0d",
             n_commit_waits, n_first_in_commit);
    void'(check(n_first_in_commit >= K_MAX * 2, "first mismatch in the commit cycle too rarely"));
    // Commits while faults and back-pressure come at random.
    rep_ready_pct = 30;
    gap_pct = 20;
    new_block(3, 3, 1'b0);
    for (int i = 0; i < 100; i++) begin
      if (rnd(0, 1)) inject('0, L'(rnd(1, 2 ** L - 1)));
      void'(request_commit(3, cycle_now + rnd(1, 6)));
      run_samples(rnd(0, 8));
      wait_ctl();
    end
    rep_ready_pct = 100;
    drive_sys = 1'b0;
    wait_reports();
    report_log.delete();
    $display("longest commit wait: %0d cycles", commit_wait_max);
  endtask

  // The self-test at every k: the first checked record after the arming edge has the bits
  // inverted; it is reported with IJ = 1 when it is the first mismatch, counted otherwise.
  task automatic t_self_test();
    int count_before;
    for (int round = 0; round < 2; round++) begin
      gap_pct = round ? 50 : 0;
      for (int k = 1; k <= K_MAX; k++) begin
        logic [L-1:0] bits;
        new_block(k, k, 1'b1);
        run_samples(20);
        bits = L'(rnd(1, 2 ** L - 1));
        strobe_inj(bits);
        void'(check(ctl_if.inj_armed && ctl_if.inj_pending_bits == bits, "injection not armed"));
        run_samples(K_MAX + 3);
        wait_reports();
        void'(check(!ctl_if.inj_armed, "injection not used"));
        void'(check(
            report_log.size() == 1 && report_log[0][26] && report_log[0][7:0] == 8'(bits),
            $sformatf(
                "k=%0d: no LIN_MISMATCH with IJ and bits %b", k, bits)
        ));
        report_log.delete();
        // With the alarm up, an injection is counted, not reported.
        count_before = ctl_if.mismatch_count;
        strobe_inj(L'(rnd(1, 2 ** L - 1)));
        run_samples(K_MAX + 3);
        void'(check(
            ctl_if.mismatch_count == count_before + 1, "injection with the alarm up not counted"
        ));
        repeat (3) @(posedge clk);
        expect_no_report("injection with the alarm up");
      end
    end
    drive_sys = 1'b0;
  endtask

  // Armed during the flush after a commit: it skips the k-1 unchecked records and applies to
  // the first checked one, whose verdict has sample 0 (spec, timing diagram for k = 3).
  task automatic t_self_test_flush();
    for (int gaps = 0; gaps < 2; gaps++) begin
      gap_pct = gaps ? 60 : 0;
      for (int k = 1; k <= K_MAX; k++) begin
        logic [L-1:0] bits;
        new_block(k, k, 1'b0);
        bits = L'(rnd(1, 2 ** L - 1));
        // Samples flow through the commit; the self-test strobe, queued behind the request, is
        // in the cycle after the commit edge, with the first sample of the new configuration.
        // At k = 1 that sample is already checked, so the injection goes to the next one.
        void'(request_commit(k));
        strobe_inj(bits);
        run_samples(K_MAX + 4);
        wait_reports();
        if (gaps == 0)
          expect_report(lin_word(1, (k == 1) ? 1 : 0, bits), $sformatf(
                        "k=%0d injection armed in the flush", k));
        else if (check(
                report_log.size() == 1 && report_log[0][26] && report_log[0][7:0] == 8'(bits),
                $sformatf(
                    "k=%0d injection in a gapped flush", k)
            ))
          report_log.delete();
      end
    end
    // Armed with no samples at all: the injection waits, through any number of idle cycles.
    drive_sys = 1'b0;
    repeat (3) @(posedge clk);
    strobe_commit(K_MAX);
    strobe_inj(TOP_BIT);
    repeat (50) @(posedge clk);
    void'(check(ctl_if.inj_armed, "injection lost with no samples"));
    drive_sys = 1'b1;
    gap_pct   = 0;
    run_samples(K_MAX + 4);
    wait_reports();
    expect_report(lin_word(1, 0, TOP_BIT), "injection after 50 idle cycles");
    drive_sys = 1'b0;
  endtask

  task automatic t_self_test_cases();
    gap_pct = 0;
    new_block(2, 2, 1'b0);
    drive_sys = 1'b0;
    repeat (3) @(posedge clk);
    // A second LIN_TEST replaces the armed one.
    strobe_inj(2'b01);
    strobe_inj(2'b10);
    void'(check(ctl_if.inj_pending_bits == 2'b10, "second injection did not replace the first"));
    drive_sys = 1'b1;
    run_samples(8);
    wait_reports();
    expect_report(lin_word(1, report_log.size() > 0 ? int'(report_log[0][25:8]) : 0, 2'b10),
                  "replaced injection");
    void'(check(!ctl_if.inj_armed, "injection used twice or not used"));
    run_samples(100);
    expect_no_report("used once");
    // A commit cancels an armed injection.
    drive_sys = 1'b0;
    repeat (3) @(posedge clk);
    strobe_inj(2'b11);
    strobe_commit(2);
    void'(check(!ctl_if.inj_armed, "commit did not cancel the injection"));
    drive_sys = 1'b1;
    run_samples(200);
    expect_no_report("cancelled injection");
    // res stalled: the injected verdict is held, a later injection is counted.
    rep_ready_pct = 0;
    strobe_inj(2'b01);
    run_samples(6);
    strobe_inj(2'b11);
    run_samples(6);
    void'(check(rep_if.valid && ctl_if.mismatch_count == 1, "held injected report, count 1"));
    rep_ready_pct = 100;
    wait_reports();
    void'(check(
        report_log.size() == 1 && report_log[0][26] && report_log[0][7:0] == 8'h01,
        "injected verdict under back-pressure"
    ));
    report_log.delete();
    // A real fault first: its verdict has IJ = 0; the injection after it is counted.
    strobe_commit(2);
    run_samples(10);
    inject('0, 2'b10);
    run_samples(5);
    strobe_inj(2'b01);
    run_samples(6);
    wait_reports();
    void'(check(
        report_log.size() == 1 && !report_log[0][26] && report_log[0][7:0] == 8'h02,
        "real fault before the injection: IJ 0, bits 10"
    ));
    report_log.delete();
    // A real fault in an injected bit of the same record cancels the inversion there (k = 1:
    // the record of a sample checks its own input).
    new_block(1, 1, 1'b0);
    drive_sys = 1'b0;
    repeat (3) @(posedge clk);
    strobe_commit(1);
    strobe_inj(2'b01);
    queue_samples(6, 0, 2'b01);
    repeat (12) @(posedge clk);
    void'(check(!ctl_if.inj_armed && !lin_alarm, "fault and injection in one bit did not cancel"));
    strobe_inj(2'b11);
    queue_samples(6, 0, 2'b01);
    repeat (12) @(posedge clk);
    wait_reports();
    expect_report(lin_word(1, 6, 2'b10), "fault in one of two injected bits");
    $display("injected records %0d: reported %0d, counted %0d", n_injected, n_inj_reported,
             n_inj_counted);
  endtask

  // Readback of staged and active rows in host layout, k and the injection (checked by the
  // monitor in every cycle), plus literal values.
  task automatic t_readback();
    drive_sys = 1'b0;
    strobe_row(0, MASK_W'(24'h7CBEEF));
    if (L > 1) strobe_row(1, MASK_W'(24'h1234));
    void'(check(m_staged[0] == MASK_W'(24'h7CBEEF), "bench: staging"));
    for (int k = 0; k <= K_MAX; k++) begin
      strobe_commit(k);
      repeat (2) @(posedge clk);
      void'(check_eq(ctl_if.order_k, 64'(k), "order_k"));
    end
    for (int k = 0; k <= K_MAX; k++) begin
      logic [MASK_W-1:0] want;
      // The committed row as the checker uses it: window positions d >= k read 0.
      want = MASK_W'(24'h7CBEEF & ((64'(1) << (k * M)) - 1));
      strobe_commit(k);
      // Between the edges, once the row READ names is 0.
      do begin
        @(posedge clk);
        #1;
      end while (ctl_if.rd_row != 3'd0);
      void'(check_eq(ctl_if.rd_active_mask, want, $sformatf("row 0 active at k=%0d", k)));
    end
    // Random staging and commits with samples flowing.
    drive_sys = 1'b1;
    gap_pct   = 30;
    for (int i = 0; i < 300; i++) begin
      case (rnd(
          0, 3
      ))
        0: strobe_commit(rnd(0, K_MAX));
        1: if (m_k != 0) strobe_inj(L'(rnd(1, 2 ** L - 1)));
        default: strobe_row(rnd(0, L - 1), MASK_W'($urandom()));
      endcase
      run_samples(rnd(0, 6));
      if (rnd(0, 9) == 0) begin
        wait_reports();
        report_log.delete();
      end
    end
    drive_sys = 1'b0;
    wait_reports();
    report_log.delete();
  endtask

  // ---------------------------------------------------------------- main
  initial begin
    int count;
    string test_name;
    n_kmax = K_MAX;
    n_l = L;
    svc_req = 1'b0;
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
    n_injected = 0;
    n_inj_reported = 0;
    n_inj_counted = 0;
    n_commit_waits = 0;
    n_first_in_commit = 0;
    commit_wait_max = 0;
    port_lat_min = 1000;
    port_lat_max = 0;
    port_lat_n = 0;
    for (int k = 0; k <= K_MAX; k++) begin
      lat_min[k] = 1000;
      lat_max[k] = 0;
      lat_n[k]   = 0;
    end
    ctl_pushed = 0;
    ctl_done = 0;
    sys_n = 1;
    sys_s = '0;
    debug_on = $test$plusargs("debug");
    if (!$value$plusargs("test=%s", test_name)) fatal_error("no +test=<name>");
    test_start(test_name);
    if (!$value$plusargs("count=%d", count)) count = 20000;
    cr.wait_cycles(4);
    cr.rst_n = 1'b1;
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
      "commit_wait": t_commit_wait();
      "self_test": t_self_test();
      "self_test_flush": t_self_test_flush();
      "self_test_cases": t_self_test_cases();
      "readback": t_readback();
      default: fatal_error($sformatf("unknown test %s", test_name));
    endcase
    drive_sys = 1'b0;
    repeat (K_MAX + 4) @(posedge clk);
    wait_reports();
    $display("%0d samples, %0d records, %0d checked, %0d mismatching, %0d LIN_MISMATCH words",
             n_samples, n_records, n_checked, n_mismatch, reports_seen);
    $display("%0d injected records (%0d reported, %0d counted), %0d commit-wait cycles",
             n_injected, n_inj_reported, n_inj_counted, n_commit_waits);
    $display("%0d same-cycle independence probes", n_probes);
    test_finish(100);
  end
endmodule

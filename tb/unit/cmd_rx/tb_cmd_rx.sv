// tb_cmd_rx: unit bench of cmd_rx. It models tree_bank, validator, walker, lin_chk and the
// result stream around the unit and checks every strobe, level and report word against a
// command-level reference model written from the specification (doc/spec.rst).
module tb_cmd_rx;
  import twig_seq_pkg::WROP_CLEAR;
  import twig_seq_pkg::WROP_WEIGHT;
  import twig_seq_pkg::WROP_YALPHA;
  import twig_seq_pkg::WROP_NODE;
  import twig_seq_pkg::WROP_BRANCH;

  localparam int X_W = 2;
  localparam int Y_W = 2;
  localparam int NODES = 32;
  localparam int W_W = 4;
  localparam int M = 4;
  localparam int L = 2;
  localparam int K_MAX = 4;
  localparam int LABEL_W = 5;
  localparam int RUN_W = 8;
  localparam int NODE_W = $clog2(NODES);
  localparam int VAL_W = (NODE_W > LABEL_W) ? NODE_W : LABEL_W;
  localparam int SUM_W = $clog2(NODES * (2 ** W_W - 1) + 1);
  localparam int NRESP = 2 ** Y_W;
  localparam int MASK_W = M * K_MAX;
  localparam logic [SUM_W-1:0] BUDGET_RESET = '1;

  // Opcodes, error reasons and codes as the specification's tables give them.
  localparam logic [3:0] OP_NOP = 4'h0;
  localparam logic [3:0] OP_CLEAR = 4'h1;
  localparam logic [3:0] OP_WEIGHT = 4'h2;
  localparam logic [3:0] OP_YALPHA = 4'h3;
  localparam logic [3:0] OP_NODE = 4'h4;
  localparam logic [3:0] OP_BRANCH = 4'h5;
  localparam logic [3:0] OP_BUDGET = 4'h6;
  localparam logic [3:0] OP_ROW = 4'h7;
  localparam logic [3:0] OP_LIN = 4'h8;
  localparam logic [3:0] OP_VALIDATE = 4'h9;
  localparam logic [3:0] OP_SWAP = 4'hA;
  localparam logic [3:0] OP_RUN = 4'hB;
  localparam logic [3:0] OP_ABORT = 4'hC;
  localparam logic [3:0] OP_STATUS = 4'hD;
  localparam logic [3:0] R_UNKNOWN = 4'd1;
  localparam logic [3:0] R_RANGE = 4'd2;
  localparam logic [3:0] R_ACTIVE = 4'd3;
  localparam logic [3:0] R_NOTVAL = 4'd4;
  localparam logic [3:0] R_BUSY = 4'd5;
  localparam logic [3:0] R_NOTREE = 4'd6;
  localparam logic [1:0] K_NONE = 2'd0;
  localparam logic [1:0] K_CHILD = 2'd1;
  localparam logic [1:0] K_LEAF = 2'd2;

  // Latencies. Strobes: registered, in the cycle after the word (spec, "Command flow").
  // swap_req: from the cycle after SWAP (spec, SWAP timing diagram). The others are bench bounds
  // where the specification gives no figure.
  localparam int STROBE_LAT = 1;
  localparam int BUDGET_LAT = 2;
  localparam int REP_LAT = 4;
  localparam int REOPEN_LAT = 2;

  // ---------------------------------------------------------------- clock, reset, DUT
  logic   clk;
  logic   rst_n;
  longint cycle;
  initial clk = 1'b0;
  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic cmd_valid;
  logic cmd_ready;
  logic [31:0] cmd_data;

  ctl_bank_if #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W)
  ) bank_if ();
  ctl_val_if #(
      .NODES(NODES),
      .W_W  (W_W)
  ) val_if ();
  ctl_walk_if #(
      .NODES(NODES),
      .W_W  (W_W),
      .RUN_W(RUN_W)
  ) walk_if ();
  ctl_lin_if #(
      .M(M),
      .K_MAX(K_MAX)
  ) lin_if ();
  word_stream_if rep_if ();

  cmd_rx #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .M(M),
      .L(L),
      .K_MAX(K_MAX),
      .LABEL_W(LABEL_W),
      .RUN_W(RUN_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd_data(cmd_data),
      .bank(bank_if.ctl),
      .val(val_if.ctl),
      .walk(walk_if.ctl),
      .lin(lin_if.ctl),
      .rep(rep_if.src)
  );

  // ---------------------------------------------------------------- test knobs
  string test_name;
  int gap_pct;  // host: probability of an idle cycle before a word
  int rep_ready_pct;  // result side: probability rep.ready is high
  int idle_pct;  // walker idle at root (swap can be acknowledged), per cycle
  bit swap_hold;  // walker never idle: a swap request waits
  int run_len_min;  // walker model: cycles busy per RUN
  int run_len_max;
  int val_min;  // validator model: cycles from start to done
  int val_max;
  bit env_random;  // walker and lin_chk levels for STATUS change at random
  bit status_spacing;  // host idles and freezes the environment around STATUS
  bit manual;  // the test process drives cmd_valid/cmd_data itself

  typedef struct packed {
    logic pass;
    logic [3:0] reason;
    logic [NODE_W-1:0] node;
    logic [SUM_W-1:0] weight;
  } val_result_t;
  val_result_t val_res_q[$];  // directed validator results; random when empty

  function automatic int unsigned rnd(int unsigned lo, int unsigned hi);
    return $urandom_range(hi, lo);
  endfunction

  // ---------------------------------------------------------------- host
  logic [31:0] cmd_q[$];
  logic freeze_env;
  logic status_out;  // a STATUS word is taken and its report not yet (set by the monitor)
  int idle_run;

  always @(posedge clk) begin : host
    logic v;
    logic took_status;
    if (!manual) begin
      v = cmd_valid;
      took_status = 1'b0;
      if (!rst_n) begin
        v = 1'b0;
      end else if (v && cmd_ready) begin
        took_status = (cmd_q[0][31:28] == OP_STATUS);
        void'(cmd_q.pop_front());
        v = 1'b0;
      end
      if (rst_n && !v && cmd_q.size() > 0 && rnd(0, 99) >= gap_pct) begin
        v = 1'b1;
        // Around STATUS the environment is frozen so that the report has one right value.
        if (status_spacing && cmd_q[0][31:28] == OP_STATUS && idle_run < 5) v = 1'b0;
      end
      idle_run <= v ? 0 : idle_run + 1;
      cmd_valid <= v;
      cmd_data <= v ? cmd_q[0] : $urandom();
      freeze_env <= status_spacing && (took_status || status_out ||
          (cmd_q.size() > 0 && cmd_q[0][31:28] == OP_STATUS));
    end
  end

  // ---------------------------------------------------------------- result side
  logic rep_ready;
  assign rep_if.ready = rep_ready;
  always @(posedge clk) rep_ready <= (rnd(0, 99) < rep_ready_pct);

  // cmd_ready and the strobes come from registers: between the edges, change the host's word
  // and rep.ready and look again.
  longint n_probes;
  always @(posedge clk) begin : comb_probe
    logic [7:0] before_flip;
    logic keep_valid;
    logic [31:0] keep_data;
    logic keep_ready;
    if (rst_n) begin
      #2;
      before_flip = {
        cmd_ready,
        bank_if.wr_valid,
        walk_if.run_start,
        walk_if.run_abort,
        lin_if.row_wr,
        lin_if.commit,
        val_if.start,
        bank_if.swap_req
      };
      keep_valid = cmd_valid;
      keep_data = cmd_data;
      keep_ready = rep_ready;
      cmd_valid = !keep_valid;
      cmd_data = $urandom();
      rep_ready = !keep_ready;
      #1;
      if (before_flip !== {cmd_ready, bank_if.wr_valid, walk_if.run_start, walk_if.run_abort,
                           lin_if.row_wr, lin_if.commit, val_if.start, bank_if.swap_req})
        $fatal(
            1,
            "[%0d] cmd_ready or a strobe follows cmd_valid/cmd_data/rep.ready in the cycle",
            cycle
        );
      cmd_valid = keep_valid;
      cmd_data  = keep_data;
      rep_ready = keep_ready;
      n_probes++;
    end
  end

  // ---------------------------------------------------------------- tree_bank model
  logic bank_active;
  logic [1:0] bank_valid;
  logic walk_idle;
  assign bank_if.active_bank = bank_active;
  assign bank_if.validated = bank_valid;
  assign bank_if.swap_ack = bank_if.swap_req && walk_idle;

  always @(posedge clk) begin : tree_bank_model
    walk_idle <= !swap_hold && (rnd(0, 99) < idle_pct);
    if (!rst_n) begin
      bank_active <= 1'b0;
      bank_valid  <= 2'b00;
    end else begin
      if (bank_if.wr_valid) begin
        if (bank_if.wr_bank == bank_active)
          $fatal(1, "[%0d] write strobe names the active bank %0d", cycle, bank_active);
        bank_valid[bank_if.wr_bank] <= 1'b0;
      end
      if (val_if.done) bank_valid[!bank_active] <= val_if.pass;
      if (bank_if.swap_req && bank_if.swap_ack) bank_active <= !bank_active;
    end
  end

  // ---------------------------------------------------------------- validator model
  logic val_done;
  logic val_pass;
  logic [3:0] val_reason;
  logic [NODE_W-1:0] val_node;
  logic [SUM_W-1:0] val_weight;
  bit val_busy;
  int val_wait;
  logic [SUM_W-1:0] val_budget_l;
  val_result_t val_cur;
  assign val_if.done   = val_done;
  assign val_if.pass   = val_pass;
  assign val_if.reason = val_reason;
  assign val_if.node   = val_node;
  assign val_if.weight = val_weight;

  function automatic val_result_t random_val_result(logic [SUM_W-1:0] budget);
    val_result_t res;
    res.pass   = (rnd(0, 99) < 60);
    res.reason = 4'd0;
    res.node   = '0;
    res.weight = '0;
    if (res.pass) begin
      res.weight = SUM_W'(rnd(0, budget));
    end else begin
      res.reason = 4'(rnd(1, 4));
      if (res.reason == 4'd4 && budget == BUDGET_RESET) res.reason = 4'd3;
      if (res.reason == 4'd1 || res.reason == 4'd2) res.node = NODE_W'(rnd(0, NODES - 1));
      if (res.reason == 4'd4) res.weight = SUM_W'(rnd(budget + 1, 2 ** SUM_W - 1));
    end
    return res;
  endfunction

  always @(posedge clk) begin : validator_model
    // Outside done the result lines carry noise: they may only be read at done.
    val_done   <= 1'b0;
    val_pass   <= 1'($urandom());
    val_reason <= 4'($urandom());
    val_node   <= NODE_W'($urandom());
    val_weight <= SUM_W'($urandom());
    if (!rst_n) begin
      val_busy = 1'b0;
    end else if (val_if.start) begin
      if (val_busy) $fatal(1, "[%0d] validator start while a pass is running", cycle);
      val_busy = 1'b1;
      val_budget_l = val_if.budget;
      val_wait = rnd(val_min, val_max);
      val_cur = (val_res_q.size() > 0) ? val_res_q.pop_front() : random_val_result(val_if.budget);
    end else if (val_busy) begin
      if (val_if.budget != val_budget_l)
        $fatal(1, "[%0d] val.budget changed during a VALIDATE pass", cycle);
    end
    if (rst_n && val_busy) begin
      if (val_wait == 0) begin
        val_done   <= 1'b1;
        val_pass   <= val_cur.pass;
        val_reason <= val_cur.reason;
        val_node   <= val_cur.node;
        val_weight <= val_cur.weight;
        val_busy = 1'b0;
      end else begin
        val_wait--;
      end
    end
  end

  // ---------------------------------------------------------------- walker model
  logic walk_busy;
  logic [1:0] walk_state;
  logic [RUN_W-1:0] walk_rep;
  logic [7:0] walk_stray;
  int walk_remain;
  assign walk_if.busy = walk_busy;
  assign walk_if.state = walk_state;
  assign walk_if.repeats_left = walk_rep;
  assign walk_if.stray_count = walk_stray;

  always @(posedge clk) begin : walker_model
    if (!rst_n) begin
      walk_busy  <= 1'b0;
      walk_state <= 2'd0;
      walk_rep   <= '0;
      walk_stray <= '0;
      walk_remain = 0;
    end else begin
      if (walk_if.run_start) begin
        if (walk_busy) $fatal(1, "[%0d] run_start while the walker is busy", cycle);
        walk_busy  <= 1'b1;
        walk_state <= 2'd1;
        walk_rep   <= walk_if.run_count - 1'b1;
        walk_remain = rnd(run_len_min, run_len_max);
      end else if (walk_busy && !freeze_env) begin
        if (walk_if.run_abort) begin
          walk_rep <= '0;
          if (walk_remain > 2) walk_remain = 2;
        end
        walk_remain--;
        if (walk_remain <= 0) begin
          walk_busy  <= 1'b0;
          walk_state <= 2'd0;
          walk_rep   <= '0;
        end else if (env_random) begin
          walk_state <= 2'(rnd(1, 2));
          if (walk_rep > 0 && rnd(0, 9) == 0) walk_rep <= walk_rep - 1'b1;
        end
      end
      if (env_random && !freeze_env && rnd(0, 99) < 4 && walk_stray != 8'hFF)
        walk_stray <= walk_stray + 1'b1;
    end
  end

  // ---------------------------------------------------------------- lin_chk model
  logic lin_armed;
  logic lin_alarm;
  logic [6:0] lin_cnt;
  assign lin_if.armed = lin_armed;
  assign lin_if.alarm = lin_alarm;
  assign lin_if.mismatch_count = lin_cnt;

  always @(posedge clk) begin : lin_model
    if (!rst_n) begin
      lin_armed <= 1'b0;
      lin_alarm <= 1'b0;
      lin_cnt   <= '0;
    end else if (lin_if.commit) begin
      lin_armed <= (lin_if.commit_k != 4'd0);
      lin_alarm <= 1'b0;
      lin_cnt   <= '0;
    end else if (env_random && !freeze_env && lin_armed && rnd(0, 99) < 3) begin
      lin_alarm <= 1'b1;
      if (lin_alarm && lin_cnt != 7'd127) lin_cnt <= lin_cnt + 1'b1;
    end
  end

  // ---------------------------------------------------------------- reference model, monitor
  typedef enum int {
    EF_WR = 0,
    EF_ROW = 1,
    EF_COMMIT = 2,
    EF_RUN = 3,
    EF_ABORT = 4,
    EF_VSTART = 5,
    EF_SWAP = 6,
    EF_BUDGET = 7
  } ef_kind_e;
  localparam int EF_N = 8;

  typedef struct packed {
    int seq;
    longint take;
    logic optional;
    logic [2:0] op;
    logic bnk;
    logic [NODE_W-1:0] node;
    logic [X_W-1:0] sym;
    logic sync;
    logic [Y_W-1:0] resp;
    logic [1:0] kind;
    logic [VAL_W-1:0] value;
    logic [W_W-1:0] weight;
    logic [NRESP-1:0] yalpha;
    logic [2:0] row;
    logic [MASK_W-1:0] mask;
    logic [3:0] k;
    logic [RUN_W-1:0] count;
    logic [SUM_W-1:0] budget;
  } effect_t;

  typedef enum int {
    S_NONE,
    S_REP,
    S_VAL,
    S_SWAP
  } stall_e;

  effect_t exq[EF_N][$];
  logic [31:0] exp_rep[$];
  longint exp_rep_due;
  bit exp_rep_seen;
  logic [31:0] rep_log[$];  // every report word taken, for the directed tests' literal checks

  // Command-level state of the reference model.
  logic m_active;
  logic [1:0] m_valid;
  logic [SUM_W-1:0] m_budget;
  logic m_armed;
  bit m_run_pending;
  int seq;

  stall_e stall_kind;
  longint stall_from;
  bit reopen_pending;
  longint reopen_by;
  longint release_cycle;
  int max_reopen;
  bit swap_active;
  bit swap_ack_prev;
  logic swap_req_prev;
  logic [SUM_W-1:0] budget_prev;
  bit rep_hold_prev;
  logic [31:0] rep_data_prev;
  logic rst_prev;
  longint last_commit_cycle;
  int n_taken[16];
  int n_err[8];
  int n_accept[16];
  logic sb_quiet;
  bit status_pending;

  function automatic logic [31:0] err_word(logic [3:0] reason, logic [3:0] opc);
    return {2'b01, 2'b00, reason, opc, 20'd0};
  endfunction

  function automatic logic [31:0] validate_word(val_result_t res);
    return {2'b10, res.pass, 1'b0, res.reason, 8'(res.node), 3'd0, 13'(res.weight)};
  endfunction

  function automatic int lat_hi(int kind);
    if (kind == EF_BUDGET) return BUDGET_LAT;
    return STROBE_LAT;
  endfunction

  function automatic int lat_lo(int kind);
    if (kind == EF_BUDGET) return 1;
    return STROBE_LAT;
  endfunction

  function automatic effect_t new_effect();
    effect_t ef;
    ef = '0;
    ef.seq = seq;
    ef.take = cycle;
    return ef;
  endfunction

  function automatic void push(int kind, effect_t ef);
    exq[kind].push_back(ef);
  endfunction

  function automatic void expect_rep(logic [31:0] word);
    exp_rep.push_back(word);
    exp_rep_due  = cycle + REP_LAT;
    exp_rep_seen = 1'b0;
  endfunction

  function automatic void reject(logic [3:0] reason, logic [3:0] opc);
    n_err[reason]++;
    expect_rep(err_word(reason, opc));
    stall_kind = S_REP;
    stall_from = cycle + 1;
  endfunction

  // Decodes one taken word against the command-level state (spec, "Command encoding",
  // "Error policy"): the first failing check names the reason; an accepted command queues the
  // strobes it must cause.
  function automatic void take_command(logic [31:0] word);
    logic [3:0] opc;
    logic bk;
    effect_t ef;
    bit busy_eff;
    logic [3:0] x;
    logic [7:0] w8;
    logic [15:0] set;
    logic [4:0] node;
    logic [3:0] resp;
    logic [1:0] kind;
    logic [2:0] row;
    logic [23:0] mask;
    logic [3:0] k;
    logic [15:0] b;
    logic [7:0] n;
    logic commit_in_flight;
    opc = word[31:28];
    bk  = word[27];
    seq++;
    n_taken[opc]++;
    ef = new_effect();
    busy_eff = m_run_pending || walk_if.busy;
    case (opc)
      OP_NOP:  n_accept[opc]++;
      OP_CLEAR: begin
        if (bk == m_active) reject(R_ACTIVE, opc);
        else begin
          ef.op  = WROP_CLEAR;
          ef.bnk = bk;
          push(EF_WR, ef);
          m_valid[bk] = 1'b0;
          n_accept[opc]++;
        end
      end
      OP_WEIGHT: begin
        x  = word[11:8];
        w8 = word[7:0];
        if (x >= 2 ** X_W || w8 >= 2 ** W_W) reject(R_RANGE, opc);
        else if (bk == m_active) reject(R_ACTIVE, opc);
        else begin
          ef.op = WROP_WEIGHT;
          ef.bnk = bk;
          ef.sym = X_W'(x);
          ef.weight = W_W'(w8);
          push(EF_WR, ef);
          m_valid[bk] = 1'b0;
          n_accept[opc]++;
        end
      end
      OP_YALPHA: begin
        set = word[15:0];
        if ((set >> NRESP) != 0) reject(R_RANGE, opc);
        else if (bk == m_active) reject(R_ACTIVE, opc);
        else begin
          ef.op = WROP_YALPHA;
          ef.bnk = bk;
          ef.yalpha = NRESP'(set);
          push(EF_WR, ef);
          m_valid[bk] = 1'b0;
          n_accept[opc]++;
        end
      end
      OP_NODE: begin
        node = word[20:16];
        x = word[11:8];
        if (node >= NODES || x >= 2 ** X_W) reject(R_RANGE, opc);
        else if (bk == m_active) reject(R_ACTIVE, opc);
        else begin
          ef.op   = WROP_NODE;
          ef.bnk  = bk;
          ef.node = NODE_W'(node);
          ef.sym  = X_W'(x);
          ef.sync = word[12];
          push(EF_WR, ef);
          m_valid[bk] = 1'b0;
          n_accept[opc]++;
        end
      end
      OP_BRANCH: begin
        node = word[20:16];
        resp = word[15:12];
        kind = word[9:8];
        w8   = word[7:0];
        if (node >= NODES || resp >= NRESP || kind == 2'd3 || (kind == K_CHILD && w8 >= NODES)
            || (kind == K_LEAF && w8 >= 2 ** LABEL_W))
          reject(R_RANGE, opc);
        else if (bk == m_active) reject(R_ACTIVE, opc);
        else begin
          ef.op = WROP_BRANCH;
          ef.bnk = bk;
          ef.node = NODE_W'(node);
          ef.resp = Y_W'(resp);
          ef.kind = kind;
          ef.value = VAL_W'(w8);
          push(EF_WR, ef);
          m_valid[bk] = 1'b0;
          n_accept[opc]++;
        end
      end
      OP_BUDGET: begin
        b = word[15:0];
        if (b >= 2 ** SUM_W) reject(R_RANGE, opc);
        else begin
          if (SUM_W'(b) != m_budget) begin
            ef.budget = SUM_W'(b);
            push(EF_BUDGET, ef);
          end
          m_budget = SUM_W'(b);
          n_accept[opc]++;
        end
      end
      OP_ROW: begin
        row  = word[26:24];
        mask = word[23:0];
        if (row >= L || (mask >> MASK_W) != 0) reject(R_RANGE, opc);
        else begin
          ef.row  = row;
          ef.mask = MASK_W'(mask);
          push(EF_ROW, ef);
          n_accept[opc]++;
        end
      end
      OP_LIN: begin
        k = word[3:0];
        if (k > K_MAX) reject(R_RANGE, opc);
        else begin
          ef.k = k;
          push(EF_COMMIT, ef);
          m_armed = (k != 4'd0);
          n_accept[opc]++;
        end
      end
      OP_VALIDATE: begin
        ef.budget = m_budget;
        push(EF_VSTART, ef);
        stall_kind = S_VAL;
        stall_from = cycle + 1;
        n_accept[opc]++;
      end
      OP_SWAP: begin
        if (!m_valid[!m_active]) reject(R_NOTVAL, opc);
        else begin
          push(EF_SWAP, ef);
          stall_kind = S_SWAP;
          stall_from = cycle + 1;
          n_accept[opc]++;
        end
      end
      OP_RUN: begin
        n = word[7:0];
        if (n == 0 || n >= 2 ** RUN_W) reject(R_RANGE, opc);
        else if (busy_eff) reject(R_BUSY, opc);
        else if (!m_valid[m_active]) reject(R_NOTREE, opc);
        else begin
          ef.count  = RUN_W'(n);
          ef.budget = m_budget;
          push(EF_RUN, ef);
          m_run_pending = 1'b1;
          n_accept[opc]++;
        end
      end
      OP_ABORT: begin
        // An ABORT with no RUN in progress has no effect; whether cmd_rx still strobes the
        // walker then is left open, so the strobe is optional.
        ef.optional = !busy_eff;
        push(EF_ABORT, ef);
        n_accept[opc]++;
      end
      OP_STATUS: begin
        commit_in_flight = (exq[EF_COMMIT].size() > 0) || (last_commit_cycle == cycle);
        expect_rep({
                   2'b11,
                   m_active,
                   m_valid[0],
                   m_valid[1],
                   walk_if.state,
                   8'(walk_if.repeats_left),
                   m_armed,
                   commit_in_flight ? 1'b0 : lin_if.alarm,
                   commit_in_flight ? 7'd0 : lin_if.mismatch_count,
                   walk_if.stray_count
                   });
        stall_kind = S_REP;
        stall_from = cycle + 1;
        status_pending = 1'b1;
        n_accept[opc]++;
      end
      default: reject(R_UNKNOWN, opc);
    endcase
  endfunction

  function automatic effect_t pop_effect(int kind, string name);
    effect_t ef;
    longint  lat;
    if (exq[kind].size() == 0) $fatal(1, "[%0d] unexpected %s strobe", cycle, name);
    ef  = exq[kind].pop_front();
    lat = cycle - ef.take;
    if (lat < lat_lo(kind) || lat > lat_hi(kind))
      $fatal(
          1,
          "[%0d] %s strobe %0d cycles after its command (spec: %0d..%0d)",
          cycle,
          name,
          lat,
          lat_lo(
              kind
          ),
          lat_hi(
              kind
          )
      );
    return ef;
  endfunction

  function automatic void model_reset();
    for (int i = 0; i < EF_N; i++) exq[i].delete();
    exp_rep.delete();
    m_active = 1'b0;
    m_valid = 2'b00;
    m_budget = BUDGET_RESET;
    m_armed = 1'b0;
    m_run_pending = 1'b0;
    stall_kind = S_NONE;
    reopen_pending = 1'b0;
    swap_active = 1'b0;
    swap_ack_prev = 1'b0;
    rep_hold_prev = 1'b0;
    budget_prev = BUDGET_RESET;
    last_commit_cycle = -10;
    status_pending = 1'b0;
  endfunction

  task automatic check_idle_outputs(string when);
    if (bank_if.wr_valid || lin_if.row_wr || lin_if.commit || walk_if.run_start || walk_if.run_abort
        || val_if.start || bank_if.swap_req || rep_if.valid)
      $fatal(1, "[%0d] %s: a strobe, swap_req or rep.valid is high", cycle, when);
    if (walk_if.budget !== BUDGET_RESET || val_if.budget !== BUDGET_RESET)
      $fatal(
          1,
          "[%0d] %s: budget %0d/%0d, reset value is %0d",
          cycle,
          when,
          walk_if.budget,
          val_if.budget,
          BUDGET_RESET
      );
  endtask

  always @(posedge clk) begin : monitor
    int max_seq;
    int min_seq;
    effect_t ef;
    logic [31:0] word;
    val_result_t vres;
    max_seq = -1;
    if (!rst_n) begin
      if (!rst_prev) check_idle_outputs("in reset");
      model_reset();
    end else begin
      if (!rst_prev) begin
        check_idle_outputs("first cycle after reset");
        if (cmd_ready !== 1'b1) $fatal(1, "[%0d] cmd_ready not high after reset", cycle);
      end
      if ($isunknown(
              cmd_ready
          ) || $isunknown(
              rep_if.valid
          ) || $isunknown(
              bank_if.wr_valid
          ) || $isunknown(
              walk_if.run_start
          ) || $isunknown(
              bank_if.swap_req
          ))
        $fatal(1, "[%0d] X on a control output", cycle);

      // cmd_ready: low through a stall, back within the bound, high otherwise (spec,
      // "Command flow").
      if (stall_kind != S_NONE && cycle >= stall_from) begin
        if (cmd_ready) $fatal(1, "[%0d] cmd_ready high while a command is in progress", cycle);
      end else if (reopen_pending) begin
        if (cmd_ready) begin
          reopen_pending = 1'b0;
          if (cycle - release_cycle > max_reopen) max_reopen = int'(cycle - release_cycle);
        end else if (cycle >= reopen_by) begin
          $fatal(1, "[%0d] cmd_ready still low %0d cycles after the command finished", cycle,
                 cycle - release_cycle);
        end
      end else if (!cmd_ready) begin
        $fatal(1, "[%0d] cmd_ready low with no command in progress", cycle);
      end

      if (cmd_valid && cmd_ready) take_command(cmd_data);

      // Strobes and levels against the queued effects.
      if (bank_if.wr_valid) begin
        ef = pop_effect(EF_WR, "wr_valid");
        if (max_seq < ef.seq) max_seq = ef.seq;
        if (bank_if.wr_op !== ef.op || bank_if.wr_bank !== ef.bnk)
          $fatal(
              1,
              "[%0d] write op/bank %0d/%0d, expected %0d/%0d",
              cycle,
              bank_if.wr_op,
              bank_if.wr_bank,
              ef.op,
              ef.bnk
          );
        case (ef.op)
          WROP_WEIGHT:
          if (bank_if.wr_sym !== ef.sym || bank_if.wr_weight !== ef.weight)
            $fatal(
                1,
                "[%0d] SET_WEIGHT x/w %0d/%0d, expected %0d/%0d",
                cycle,
                bank_if.wr_sym,
                bank_if.wr_weight,
                ef.sym,
                ef.weight
            );
          WROP_YALPHA:
          if (bank_if.wr_yalpha !== ef.yalpha)
            $fatal(1, "[%0d] SET_YALPHA set %h, expected %h", cycle, bank_if.wr_yalpha, ef.yalpha);
          WROP_NODE:
          if (bank_if.wr_node !== ef.node || bank_if.wr_sym !== ef.sym ||
              bank_if.wr_sync !== ef.sync)
            $fatal(
                1,
                "[%0d] WR_NODE node/x/sync %0d/%0d/%0d, expected %0d/%0d/%0d",
                cycle,
                bank_if.wr_node,
                bank_if.wr_sym,
                bank_if.wr_sync,
                ef.node,
                ef.sym,
                ef.sync
            );
          WROP_BRANCH:
          if (bank_if.wr_node !== ef.node || bank_if.wr_resp !== ef.resp ||
              bank_if.wr_kind !== ef.kind || (ef.kind != K_NONE && bank_if.wr_value !== ef.value))
            $fatal(
                1,
                "[%0d] WR_BRANCH node/y/kind/value %0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d",
                cycle,
                bank_if.wr_node,
                bank_if.wr_resp,
                bank_if.wr_kind,
                bank_if.wr_value,
                ef.node,
                ef.resp,
                ef.kind,
                ef.value
            );
          default: ;
        endcase
      end
      if (lin_if.row_wr) begin
        ef = pop_effect(EF_ROW, "row_wr");
        if (max_seq < ef.seq) max_seq = ef.seq;
        if (lin_if.row_idx !== ef.row || lin_if.row_mask !== ef.mask)
          $fatal(
              1,
              "[%0d] SET_LIN_ROW row/mask %0d/%h, expected %0d/%h",
              cycle,
              lin_if.row_idx,
              lin_if.row_mask,
              ef.row,
              ef.mask
          );
      end
      if (lin_if.commit) begin
        ef = pop_effect(EF_COMMIT, "commit");
        if (max_seq < ef.seq) max_seq = ef.seq;
        last_commit_cycle = cycle;
        if (lin_if.commit_k !== ef.k)
          $fatal(1, "[%0d] SET_LIN k %0d, expected %0d", cycle, lin_if.commit_k, ef.k);
      end
      if (walk_if.run_start) begin
        ef = pop_effect(EF_RUN, "run_start");
        if (max_seq < ef.seq) max_seq = ef.seq;
        if (walk_if.run_count !== ef.count || walk_if.budget !== ef.budget)
          $fatal(
              1,
              "[%0d] run_start count/budget %0d/%0d, expected %0d/%0d",
              cycle,
              walk_if.run_count,
              walk_if.budget,
              ef.count,
              ef.budget
          );
      end
      if (walk_if.run_abort) begin
        ef = pop_effect(EF_ABORT, "abort");
        if (!ef.optional && max_seq < ef.seq) max_seq = ef.seq;
      end
      if (val_if.start) begin
        ef = pop_effect(EF_VSTART, "val.start");
        if (max_seq < ef.seq) max_seq = ef.seq;
        if (val_if.budget !== ef.budget)
          $fatal(1, "[%0d] val.budget %0d at start, expected %0d", cycle, val_if.budget, ef.budget);
      end
      if (walk_if.budget !== val_if.budget)
        $fatal(
            1,
            "[%0d] walk.budget %0d and val.budget %0d differ",
            cycle,
            walk_if.budget,
            val_if.budget
        );
      if (walk_if.budget !== budget_prev) begin
        ef = pop_effect(EF_BUDGET, "budget change");
        if (max_seq < ef.seq) max_seq = ef.seq;
        if (walk_if.budget !== ef.budget)
          $fatal(1, "[%0d] budget %0d, expected %0d", cycle, walk_if.budget, ef.budget);
      end
      budget_prev = walk_if.budget;
      if (walk_if.busy) m_run_pending = 1'b0;

      // Swap request: raised once per accepted SWAP, held until swap_ack, then dropped.
      if (swap_ack_prev && bank_if.swap_req)
        $fatal(1, "[%0d] swap_req still high in the cycle after swap_ack", cycle);
      if (bank_if.swap_req && !swap_req_prev) begin
        ef = pop_effect(EF_SWAP, "swap_req");
        if (max_seq < ef.seq) max_seq = ef.seq;
        swap_active = 1'b1;
      end
      if (swap_active && !bank_if.swap_req)
        $fatal(1, "[%0d] swap_req fell without swap_ack", cycle);
      swap_ack_prev = bank_if.swap_req && bank_if.swap_ack;
      if (swap_ack_prev) begin
        m_active = !m_active;
        swap_active = 1'b0;
        if (stall_kind == S_SWAP) begin
          stall_kind = S_NONE;
          reopen_pending = 1'b1;
          release_cycle = cycle;
          reopen_by = cycle + 1;  // spec SWAP timing diagram: cmd_ready high after swap_ack
        end
      end
      swap_req_prev = bank_if.swap_req;

      // Validator answer: the report follows, and the shadow flag takes the result.
      if (val_if.done) begin
        if (stall_kind != S_VAL) $fatal(1, "[%0d] validator done with no VALIDATE", cycle);
        vres.pass   = val_if.pass;
        vres.reason = val_if.reason;
        vres.node   = val_if.node;
        vres.weight = val_if.weight;
        expect_rep(validate_word(vres));
        m_valid[!m_active] = val_if.pass;
      end

      // Report stream: valid/ready rule, exact words, in order.
      if (rep_hold_prev && (!rep_if.valid || rep_if.data !== rep_data_prev))
        $fatal(1, "[%0d] rep word withdrawn or changed under back-pressure", cycle);
      if (rep_if.valid) begin
        if (exp_rep.size() == 0) $fatal(1, "[%0d] unexpected report word %h", cycle, rep_if.data);
        exp_rep_seen = 1'b1;
        if (rep_if.ready) begin
          word = exp_rep.pop_front();
          rep_log.push_back(rep_if.data);
          if (rep_if.data !== word)
            $fatal(1, "[%0d] report word %h, expected %h", cycle, rep_if.data, word);
          if (stall_kind == S_REP || stall_kind == S_VAL) begin
            stall_kind = S_NONE;
            reopen_pending = 1'b1;
            release_cycle = cycle;
            reopen_by = cycle + REOPEN_LAT;
          end
          status_pending = 1'b0;
        end
      end
      rep_hold_prev = rep_if.valid && !rep_if.ready;
      rep_data_prev = rep_if.data;
      if (exp_rep.size() > 0 && !exp_rep_seen && cycle > exp_rep_due)
        $fatal(1, "[%0d] report word %h not offered in time", cycle, exp_rep[0]);

      // Deadlines, and no command's effect before an earlier command's effect.
      min_seq = 32'h7fffffff;
      for (int i = 0; i < EF_N; i++) begin
        while (exq[i].size() > 0 && exq[i][0].optional && cycle >= exq[i][0].take + lat_hi(
            i
        ))
        void'(exq[i].pop_front());
        if (exq[i].size() > 0) begin
          if (cycle >= exq[i][0].take + lat_hi(i))
            $fatal(
                1,
                "[%0d] missing effect (kind %0d) of the command taken in cycle %0d",
                cycle,
                i,
                exq[i][0].take
            );
          if (!exq[i][0].optional && exq[i][0].seq < min_seq) min_seq = exq[i][0].seq;
        end
      end
      if (max_seq >= 0 && min_seq < max_seq)
        $fatal(1, "[%0d] effects out of command order (%0d before %0d)", cycle, max_seq, min_seq);
    end
    rst_prev = rst_n;
    status_out <= status_pending;
    begin
      bit quiet;
      quiet = (stall_kind == S_NONE) && !reopen_pending && exp_rep.size() == 0 && !swap_active;
      for (int i = 0; i < EF_N; i++) if (exq[i].size() > 0) quiet = 1'b0;
      sb_quiet <= quiet;
    end
  end

  // ---------------------------------------------------------------- command words
  function automatic logic [31:0] c_op(logic [3:0] opc);
    return {opc, 28'd0};
  endfunction
  function automatic logic [31:0] c_clear(logic bk);
    return {OP_CLEAR, bk, 27'd0};
  endfunction
  function automatic logic [31:0] c_weight(logic bk, int x, int w);
    return {OP_WEIGHT, bk, 15'd0, 4'(x), 8'(w)};
  endfunction
  function automatic logic [31:0] c_yalpha(logic bk, int set);
    return {OP_YALPHA, bk, 11'd0, 16'(set)};
  endfunction
  function automatic logic [31:0] c_node(logic bk, int node, bit sync, int x);
    return {OP_NODE, bk, 6'd0, 5'(node), 3'd0, sync, 4'(x), 8'd0};
  endfunction
  function automatic logic [31:0] c_branch(logic bk, int node, int y, int kind, int value);
    return {OP_BRANCH, bk, 6'd0, 5'(node), 4'(y), 2'd0, 2'(kind), 8'(value)};
  endfunction
  function automatic logic [31:0] c_budget(int b);
    return {OP_BUDGET, 12'd0, 16'(b)};
  endfunction
  function automatic logic [31:0] c_row(int row, int mask);
    return {OP_ROW, 1'b0, 3'(row), 24'(mask)};
  endfunction
  function automatic logic [31:0] c_lin(int k);
    return {OP_LIN, 24'd0, 4'(k)};
  endfunction
  function automatic logic [31:0] c_run(int n);
    return {OP_RUN, 20'd0, 8'(n)};
  endfunction

  // Bits a command uses; the others are reserved and must be ignored.
  function automatic logic [31:0] used_bits(logic [3:0] opc);
    case (opc)
      OP_CLEAR: return 32'hF800_0000;
      OP_WEIGHT: return 32'hF800_0FFF;
      OP_YALPHA: return 32'hF800_FFFF;
      OP_NODE: return 32'hF81F_1F00;
      OP_BRANCH: return 32'hF81F_F3FF;
      OP_BUDGET: return 32'hF000_FFFF;
      OP_ROW: return 32'hF7FF_FFFF;
      OP_LIN: return 32'hF000_000F;
      OP_RUN: return 32'hF000_00FF;
      default: return 32'hF000_0000;
    endcase
  endfunction

  function automatic logic [31:0] with_reserved(logic [31:0] word);
    logic [31:0] used;
    used = used_bits(word[31:28]);
    return (word & used) | ($urandom() & ~used);
  endfunction

  // A random command: mostly legal fields, sometimes out of range, random bank, random
  // reserved bits.
  function automatic logic [31:0] random_cmd();
    int pick;
    logic [3:0] opc;
    logic [31:0] word;
    logic bk;
    bit legal;
    pick = rnd(0, 99);
    legal = (rnd(0, 99) < 75);
    bk = (rnd(0, 99) < 70) ? !m_active : m_active;
    if (pick < 10) opc = OP_WEIGHT;
    else if (pick < 16) opc = OP_YALPHA;
    else if (pick < 26) opc = OP_NODE;
    else if (pick < 40) opc = OP_BRANCH;
    else if (pick < 44) opc = OP_CLEAR;
    else if (pick < 49) opc = OP_BUDGET;
    else if (pick < 54) opc = OP_ROW;
    else if (pick < 58) opc = OP_LIN;
    else if (pick < 66) opc = OP_VALIDATE;
    else if (pick < 72) opc = OP_SWAP;
    else if (pick < 80) opc = OP_RUN;
    else if (pick < 85) opc = OP_ABORT;
    else if (pick < 90) opc = OP_STATUS;
    else if (pick < 95) opc = OP_NOP;
    else opc = 4'(rnd(14, 15));
    word = $urandom();
    case (opc)
      OP_WEIGHT:
      if (legal) word = c_weight(bk, rnd(0, 2 ** X_W - 1), rnd(0, 2 ** W_W - 1));
      else word = c_weight(bk, rnd(0, 15), rnd(0, 255));
      OP_YALPHA:
      if (legal) word = c_yalpha(bk, rnd(0, 2 ** NRESP - 1));
      else word = c_yalpha(bk, rnd(0, 65535));
      OP_NODE:
      word = c_node(bk, rnd(0, 31), 1'(rnd(0, 1)), legal ? rnd(0, 2 ** X_W - 1) : rnd(0, 15));
      OP_BRANCH: begin
        int kind;
        kind = legal ? rnd(0, 2) : rnd(0, 3);
        word = c_branch(
            bk,
            rnd(
                0, 31
            ),
            legal ? rnd(
                0, NRESP - 1
            ) : rnd(
                0, 15
            ),
            kind,
            (legal && kind != 0) ? rnd(
                0, (kind == 1) ? NODES - 1 : 2 ** LABEL_W - 1
            ) : rnd(
                0, 255)
        );
      end
      OP_CLEAR: word = c_clear(bk);
      OP_BUDGET: word = c_budget(legal ? rnd(0, 2 ** SUM_W - 1) : rnd(0, 65535));
      OP_ROW:
      word = c_row(
          legal ? rnd(
              0, L - 1
          ) : rnd(
              0, 7
          ),
          legal ? rnd(
              0, 2 ** MASK_W - 1) : $urandom() & 24'hFFFFFF
      );
      OP_LIN: word = c_lin(legal ? rnd(0, K_MAX) : rnd(0, 15));
      OP_RUN: word = c_run(legal ? rnd(1, 2 ** RUN_W - 1) : rnd(0, 255));
      default: word = c_op(opc);
    endcase
    if (opc >= 4'hE) word = {opc, 28'($urandom())};
    if (rnd(0, 1) == 1) word = with_reserved(word);
    return word;
  endfunction

  // ---------------------------------------------------------------- test tasks
  task automatic send(logic [31:0] word);
    cmd_q.push_back(word);
  endtask

  task automatic wait_quiet();
    int stable;
    stable = 0;
    while (stable < 4) begin
      @(posedge clk);
      if (cmd_q.size() == 0 && !cmd_valid && sb_quiet && !walk_if.busy) stable++;
      else stable = 0;
    end
  endtask

  task automatic wait_drained();
    int stable;
    stable = 0;
    while (stable < 4) begin
      @(posedge clk);
      if (cmd_q.size() == 0 && !cmd_valid && sb_quiet) stable++;
      else stable = 0;
    end
  endtask

  task automatic expect_log(logic [31:0] word, string what);
    logic [31:0] got;
    if (rep_log.size() == 0) $fatal(1, "%s: no report word, expected %h", what, word);
    got = rep_log.pop_front();
    if (got !== word) $fatal(1, "%s: report word %h, expected %h", what, got, word);
  endtask

  task automatic expect_log_empty(string what);
    if (rep_log.size() != 0) $fatal(1, "%s: unexpected report word %h", what, rep_log[0]);
  endtask

  task automatic apply_reset(int cycles);
    cmd_q.delete();
    val_res_q.delete();
    rst_n <= 1'b0;
    $display("[%0d] reset for %0d cycles", cycle + 1, cycles);
    $fflush();
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    rep_log.delete();
  endtask

  task automatic push_val(bit pass, int reason, int node, int weight);
    val_result_t res;
    res.pass   = pass;
    res.reason = 4'(reason);
    res.node   = NODE_W'(node);
    res.weight = SUM_W'(weight);
    val_res_q.push_back(res);
  endtask

  // Validates the shadow bank (pass) and swaps it in; the walker model is idle.
  task automatic make_active_valid();
    push_val(1'b1, 0, 0, 3);
    send(c_op(OP_VALIDATE));
    send(c_op(OP_SWAP));
    wait_quiet();
    expect_log({2'b10, 1'b1, 1'b0, 4'd0, 8'd0, 3'd0, 13'd3}, "VALIDATE pass");
  endtask

  // The customer example of the specification, word for word.
  task automatic customer_example();
    logic [31:0] words[16] = '{
        32'h28000001,
        32'h28000102,
        32'h28000203,
        32'h3800000F,
        32'h48000100,
        32'h58000103,
        32'h58001205,
        32'h48031000,
        32'h58030201,
        32'h60000028,
        32'h70000081,
        32'h71000022,
        32'h80000002,
        32'h90000000,
        32'hA0000000,
        32'hB0000010
    };
    push_val(1'b1, 0, 0, 3);
    foreach (words[i]) send(words[i]);
    wait_quiet();
    expect_log(32'hA0000003, "customer example VALIDATE");
    expect_log_empty("customer example");
  endtask

  // ---------------------------------------------------------------- tests
  task automatic t_reset_state();
    repeat (20) @(posedge clk);
    send(c_op(OP_STATUS));
    wait_quiet();
    expect_log(32'hC000_0000, "STATUS after reset");
    expect_log_empty("reset_state");
  endtask

  task automatic t_throughput();
    // A stream of non-reporting commands runs at one word per cycle: the monitor fails on any
    // cycle cmd_ready is low without a command in progress.
    longint start;
    gap_pct = 0;
    for (int i = 0; i < 200; i++) begin
      case (i % 6)
        0: send(with_reserved(c_op(OP_NOP)));
        1: send(with_reserved(c_weight(1, i % 4, i % 16)));
        2: send(with_reserved(c_budget(i)));
        3: send(with_reserved(c_row(i % 2, i * 77)));
        4: send(with_reserved(c_lin(i % 5)));
        default: send(with_reserved(c_op(OP_ABORT)));
      endcase
    end
    @(posedge clk);
    start = cycle;
    wait_drained();
    $display("throughput: 200 words in %0d cycles", cycle - start - 4);
    if (cycle - start - 4 > 210) $fatal(1, "non-reporting commands not at one word per cycle");
    expect_log_empty("throughput");
  endtask

  task automatic t_writes();
    gap_pct = 0;
    send(c_clear(1));
    for (int x = 0; x < 4; x++) send(c_weight(1, x, (x * 5) % 16));
    send(c_weight(1, 3, 15));
    send(c_weight(1, 0, 0));
    for (int s = 0; s < 16; s++) send(c_yalpha(1, s));
    for (int n = 0; n < 32; n++) send(c_node(1, n, n % 3 == 0, n % 4));
    for (int n = 0; n < 32; n += 5)
      for (int y = 0; y < 4; y++) begin
        send(c_branch(1, n, y, 0, 8'hFF));
        send(c_branch(1, n, y, 1, 31 - n));
        send(c_branch(1, n, y, 2, (n + y) % 32));
      end
    send(c_branch(1, 31, 3, 2, 31));
    send(c_branch(1, 30, 3, 1, 31));
    gap_pct = 30;
    for (int i = 0; i < 300; i++) begin
      case (rnd(
          0, 4
      ))
        0: send(with_reserved(c_clear(1)));
        1: send(with_reserved(c_weight(1, rnd(0, 3), rnd(0, 15))));
        2: send(with_reserved(c_yalpha(1, rnd(0, 15))));
        3: send(with_reserved(c_node(1, rnd(0, 31), 1'(rnd(0, 1)), rnd(0, 3))));
        default: send(with_reserved(c_branch(1, rnd(0, 31), rnd(0, 3), rnd(0, 2), rnd(0, 31))));
      endcase
    end
    wait_quiet();
    expect_log_empty("writes");
  endtask

  task automatic t_unknown_op();
    rep_ready_pct = 50;
    send(32'hE000_0000);
    send(32'hF000_0000);
    send(32'hEFFF_FFFF);
    send(32'hF812_3456);
    send(with_reserved(32'hE000_0000));
    send(c_op(OP_NOP));
    wait_quiet();
    expect_log(32'h41E0_0000, "UNKNOWN_OP 0xE");
    expect_log(32'h41F0_0000, "UNKNOWN_OP 0xF");
    expect_log(32'h41E0_0000, "UNKNOWN_OP 0xE, all bits set");
    expect_log(32'h41F0_0000, "UNKNOWN_OP 0xF, random bits");
    expect_log(32'h41E0_0000, "UNKNOWN_OP 0xE, random bits");
    expect_log_empty("unknown_op");
  endtask

  task automatic range_case(logic [31:0] word, string what);
    send(word);
    wait_quiet();
    expect_log({2'b01, 2'b00, R_RANGE, word[31:28], 20'd0}, what);
    expect_log_empty(what);
  endtask

  task automatic accept_case(logic [31:0] word, string what);
    send(word);
    wait_quiet();
    expect_log_empty(what);
  endtask

  task automatic t_range();
    // At the default parameters node >= NODES (5-bit field, NODES = 32) and n >= 2^RUN_W (8-bit
    // field, RUN_W = 8) cannot be encoded, so those two RANGE cases are not reachable here.
    range_case(c_weight(1, 4, 1), "SET_WEIGHT x=4");
    range_case(c_weight(1, 15, 1), "SET_WEIGHT x=15");
    range_case(c_weight(1, 0, 16), "SET_WEIGHT w=16");
    range_case(c_weight(1, 0, 255), "SET_WEIGHT w=255");
    range_case(c_weight(0, 4, 16), "SET_WEIGHT active bank, x=4: RANGE first");
    accept_case(c_weight(1, 3, 15), "SET_WEIGHT x=3 w=15");
    for (int bit_idx = 4; bit_idx < 16; bit_idx++)
      range_case(c_yalpha(1, (1 << bit_idx) | 1), $sformatf("SET_YALPHA bit %0d", bit_idx));
    range_case(c_yalpha(0, 16'h0010), "SET_YALPHA active bank, bit 4: RANGE first");
    accept_case(c_yalpha(1, 16'h000F), "SET_YALPHA {0..3}");
    range_case(c_node(1, 0, 0, 4), "WR_NODE x=4");
    range_case(c_node(1, 31, 1, 15), "WR_NODE x=15");
    range_case(c_node(0, 3, 0, 4), "WR_NODE active bank, x=4: RANGE first");
    accept_case(c_node(1, 31, 1, 3), "WR_NODE node=31 x=3");
    range_case(c_branch(1, 0, 4, 1, 1), "WR_BRANCH y=4");
    range_case(c_branch(1, 0, 15, 0, 0), "WR_BRANCH y=15");
    range_case(c_branch(1, 0, 0, 3, 0), "WR_BRANCH kind=3");
    range_case(c_branch(1, 0, 0, 1, 32), "WR_BRANCH CHILD 32");
    range_case(c_branch(1, 0, 0, 1, 255), "WR_BRANCH CHILD 255");
    range_case(c_branch(1, 0, 0, 2, 32), "WR_BRANCH LEAF 32");
    range_case(c_branch(1, 0, 0, 2, 255), "WR_BRANCH LEAF 255");
    range_case(c_branch(0, 0, 0, 2, 32), "WR_BRANCH active bank, LEAF 32: RANGE first");
    accept_case(c_branch(1, 0, 3, 1, 31), "WR_BRANCH CHILD 31");
    accept_case(c_branch(1, 0, 3, 2, 31), "WR_BRANCH LEAF 31");
    accept_case(c_branch(1, 0, 3, 0, 255), "WR_BRANCH NONE, value ignored");
    range_case(c_budget(512), "SET_BUDGET 512");
    range_case(c_budget(16'hFFFF), "SET_BUDGET 65535");
    accept_case(c_budget(511), "SET_BUDGET 511");
    accept_case(c_budget(0), "SET_BUDGET 0");
    for (int row = 2; row < 8; row++)
      range_case(c_row(row, 1), $sformatf("SET_LIN_ROW row %0d", row));
    for (int bit_idx = 16; bit_idx < 24; bit_idx++)
      range_case(c_row(0, 1 << bit_idx), $sformatf("SET_LIN_ROW mask bit %0d", bit_idx));
    accept_case(c_row(1, 16'hFFFF), "SET_LIN_ROW row 1 mask 0xFFFF");
    for (int k = 5; k < 16; k++) range_case(c_lin(k), $sformatf("SET_LIN k=%0d", k));
    for (int k = 0; k <= 4; k++) accept_case(c_lin(k), $sformatf("SET_LIN k=%0d", k));
    range_case(c_run(0), "RUN 0 with no tree: RANGE first");
  endtask

  task automatic t_active_bank();
    logic [ 3:0] ops  [5] = '{OP_CLEAR, OP_WEIGHT, OP_YALPHA, OP_NODE, OP_BRANCH};
    logic [31:0] words[5];
    // After reset bank A is active.
    words = '{
        c_clear(0),
        c_weight(0, 1, 2),
        c_yalpha(0, 3),
        c_node(0, 0, 0, 1),
        c_branch(0, 0, 0, 2, 5)
    };
    foreach (words[i]) begin
      send(words[i]);
      wait_quiet();
      expect_log({2'b01, 2'b00, R_ACTIVE, ops[i], 20'd0}, $sformatf("ACTIVE_BANK op %0h", ops[i]));
    end
    make_active_valid();  // now B is active
    words = '{
        c_clear(1),
        c_weight(1, 1, 2),
        c_yalpha(1, 3),
        c_node(1, 0, 0, 1),
        c_branch(1, 0, 0, 2, 5)
    };
    foreach (words[i]) begin
      send(with_reserved(words[i]));
      wait_quiet();
      expect_log({2'b01, 2'b00, R_ACTIVE, ops[i], 20'd0}, $sformatf("ACTIVE_BANK B op %0h", ops[i]
                 ));
    end
    words = '{
        c_clear(0),
        c_weight(0, 1, 2),
        c_yalpha(0, 3),
        c_node(0, 0, 0, 1),
        c_branch(0, 0, 0, 2, 5)
    };
    foreach (words[i]) send(words[i]);
    wait_quiet();
    expect_log_empty("writes to the new shadow bank A");
  endtask

  task automatic t_not_validated();
    send(c_op(OP_SWAP));
    wait_quiet();
    expect_log(32'h44A0_0000, "SWAP after reset");
    push_val(1'b0, 1, 7, 0);
    send(c_op(OP_VALIDATE));
    send(c_op(OP_SWAP));
    wait_quiet();
    expect_log({2'b10, 1'b0, 1'b0, 4'd1, 8'd7, 3'd0, 13'd0}, "VALIDATE BAD_SYMBOL");
    expect_log(32'h44A0_0000, "SWAP after a failed VALIDATE");
    // A write right before SWAP clears the flag the SWAP checks.
    push_val(1'b1, 0, 0, 9);
    send(c_op(OP_VALIDATE));
    send(c_node(1, 4, 0, 1));
    send(c_op(OP_SWAP));
    wait_quiet();
    expect_log({2'b10, 1'b1, 1'b0, 4'd0, 8'd0, 3'd0, 13'd9}, "VALIDATE pass");
    expect_log(32'h44A0_0000, "SWAP in the cycle after a write");
    push_val(1'b1, 0, 0, 9);
    send(c_op(OP_VALIDATE));
    send(c_clear(1));
    repeat (6) send(c_op(OP_NOP));
    send(c_op(OP_SWAP));
    wait_quiet();
    expect_log({2'b10, 1'b1, 1'b0, 4'd0, 8'd0, 3'd0, 13'd9}, "VALIDATE pass");
    expect_log(32'h44A0_0000, "SWAP after CLEAR");
    // A rejected write to the active bank leaves the shadow flag alone.
    push_val(1'b1, 0, 0, 9);
    send(c_op(OP_VALIDATE));
    send(c_weight(0, 1, 1));
    send(c_op(OP_SWAP));
    wait_quiet();
    expect_log({2'b10, 1'b1, 1'b0, 4'd0, 8'd0, 3'd0, 13'd9}, "VALIDATE pass");
    expect_log(32'h4320_0000, "SET_WEIGHT to the active bank");
    expect_log_empty("SWAP after a rejected write is accepted");
  endtask

  task automatic t_validate();
    val_result_t results[6];
    results[0] = '{1'b1, 4'd0, 5'd0, 9'd3};
    results[1] = '{1'b0, 4'd1, 5'd31, 9'd0};
    results[2] = '{1'b0, 4'd2, 5'd17, 9'd0};
    results[3] = '{1'b0, 4'd3, 5'd0, 9'd0};
    results[4] = '{1'b0, 4'd4, 5'd0, 9'd300};
    results[5] = '{1'b1, 4'd0, 5'd0, 9'd511};
    rep_ready_pct = 40;
    for (int round = 0; round < 3; round++) begin
      val_min = (round == 0) ? 0 : 1;
      val_max = (round == 0) ? 0 : NODES + 1;
      foreach (results[i]) begin
        val_res_q.push_back(results[i]);
        send(c_op(OP_VALIDATE));
        send(c_op(OP_STATUS));  // waits behind the VALIDATE
      end
      wait_quiet();
      foreach (results[i]) begin
        expect_log(validate_word(results[i]), $sformatf("VALIDATE result %0d", i));
        if (rep_log.size() == 0 || rep_log[0][31:30] != 2'b11)
          $fatal(1, "STATUS did not follow its VALIDATE report");
        void'(rep_log.pop_front());
      end
    end
    expect_log_empty("validate");
    // Budget in force goes with the start.
    send(c_budget(40));
    val_res_q.push_back('{1'b0, 4'd4, 5'd0, 9'd41});
    send(c_op(OP_VALIDATE));
    wait_quiet();
    expect_log(32'h8400_0029, "VALIDATE OVER_BUDGET 41 at budget 40");
  endtask

  task automatic t_swap();
    push_val(1'b1, 0, 0, 3);
    send(c_op(OP_VALIDATE));
    wait_quiet();
    expect_log(32'hA000_0003, "VALIDATE pass");
    // The walker is not at the root for a while: swap_req waits, later commands wait.
    swap_hold = 1'b1;
    send(c_op(OP_SWAP));
    send(c_weight(0, 1, 1));  // bank A is still active until the swap
    send(c_op(OP_STATUS));
    repeat (40) @(posedge clk);
    if (cmd_q.size() != 2) $fatal(1, "commands after a pending SWAP were taken");
    if (!bank_if.swap_req) $fatal(1, "swap_req not held while the walker is busy");
    swap_hold = 1'b0;
    wait_quiet();
    expect_log(32'hE800_0000, "STATUS after SWAP: B active, B validated, A cleared");
    // Second SWAP without validating A: rejected; then validate A and roll back and forth.
    send(c_op(OP_SWAP));
    wait_quiet();
    expect_log(32'h44A0_0000, "SWAP of the unvalidated bank A");
    push_val(1'b1, 0, 0, 5);
    send(c_op(OP_VALIDATE));
    send(c_op(OP_SWAP));
    send(c_op(OP_STATUS));
    send(c_op(OP_SWAP));
    send(c_op(OP_STATUS));
    send(c_op(OP_SWAP));
    send(c_op(OP_STATUS));
    wait_quiet();
    expect_log(32'hA000_0005, "VALIDATE A");
    expect_log(32'hD800_0000, "A active, both validated");
    expect_log(32'hF800_0000, "rollback: B active, both validated");
    expect_log(32'hD800_0000, "A active again");
    // Swap with random walker idleness and back-pressure.
    idle_pct = 20;
    rep_ready_pct = 50;
    for (int i = 0; i < 20; i++) begin
      send(c_op(OP_SWAP));
      send(c_op(OP_NOP));
    end
    wait_quiet();
    expect_log_empty("20 swaps");
  endtask

  task automatic t_run();
    int run_len;
    send(c_run(16));
    wait_quiet();
    expect_log(32'h46B0_0000, "RUN with no tree");
    make_active_valid();
    run_len_min = 30;
    run_len_max = 30;
    send(c_run(16));
    repeat (8) @(posedge clk);
    send(c_run(3));
    send(c_op(OP_ABORT));
    send(c_run(0));
    wait_quiet();
    expect_log(32'h45B0_0000, "RUN while busy");
    expect_log(32'h42B0_0000, "RUN 0 while busy: RANGE first");
    // A RUN in the cycle right after an accepted RUN, before busy rises.
    gap_pct = 0;
    send(c_run(1));
    send(c_run(2));
    wait_quiet();
    expect_log(32'h45B0_0000, "RUN in the cycle after an accepted RUN");
    // ABORT in the cycle after an accepted RUN, before busy rises: the strobe is due.
    send(c_run(7));
    send(c_op(OP_ABORT));
    wait_quiet();
    expect_log_empty("ABORT right after RUN");
    send(c_run(255));
    wait_quiet();
    send(c_op(OP_ABORT));  // idle: no effect
    wait_quiet();
    expect_log_empty("RUN 255, ABORT idle");
    // RUN in the last busy cycle is BUSY; RUN in the first cycle busy is low is accepted.
    for (int variant = 0; variant < 2; variant++) begin
      run_len = 10;
      run_len_min = run_len;
      run_len_max = run_len;
      manual = 1'b1;
      @(posedge clk);
      cmd_valid <= 1'b1;
      cmd_data  <= c_run(1);
      @(posedge clk);
      while (!cmd_ready) @(posedge clk);
      // Taken in cycle c: run_start in c+1, busy in c+2 .. c+1+run_len.
      cmd_valid <= 1'b0;
      repeat (run_len + variant) @(posedge clk);
      cmd_valid <= 1'b1;
      cmd_data  <= c_run(4);
      @(posedge clk);
      if (!cmd_ready) $fatal(1, "cmd_ready low at the second RUN");
      if (walk_if.busy !== (variant == 0)) $fatal(1, "bench timing: busy %0d", walk_if.busy);
      cmd_valid <= 1'b0;
      manual = 1'b0;
      wait_quiet();
      if (variant == 0) expect_log(32'h45B0_0000, "RUN in the last busy cycle");
      else expect_log_empty("RUN in the first idle cycle");
    end
  endtask

  task automatic t_budget();
    make_active_valid();
    gap_pct = 0;
    send(c_budget(40));
    send(c_run(2));  // run_start must carry the new budget
    wait_quiet();
    send(c_budget(512));
    send(c_budget(40));  // no change
    send(c_budget(0));
    push_val(1'b1, 0, 0, 0);
    send(c_op(OP_VALIDATE));
    send(c_budget(511));
    send(c_run(1));
    wait_quiet();
    expect_log(32'h4260_0000, "SET_BUDGET 512");
    expect_log(32'hA000_0000, "VALIDATE at budget 0");
    for (int i = 0; i < 100; i++) begin
      send(with_reserved(c_budget(rnd(0, 600))));
      if (i % 10 == 0) send(c_run(1));
    end
    wait_quiet();
  endtask

  task automatic t_lin();
    gap_pct = 0;
    send(c_row(0, 24'h81));
    send(c_row(1, 24'h22));
    send(c_lin(2));
    for (int k = 0; k <= K_MAX; k++) send(c_lin(k));
    for (int k = K_MAX; k >= 0; k--) send(with_reserved(c_lin(k)));
    for (int i = 0; i < 50; i++) begin
      send(with_reserved(c_row(rnd(0, L - 1), rnd(0, 2 ** MASK_W - 1))));
      if (i % 7 == 0) send(c_lin(rnd(0, K_MAX)));
    end
    send(c_row(1, 24'h8000));
    send(c_lin(4));
    wait_quiet();
    expect_log_empty("lin");
  endtask

  task automatic t_status();
    // Directed levels.
    make_active_valid();  // B active, B validated
    run_len_min = 200;
    run_len_max = 200;
    send(c_run(9));
    wait_drained();
    send(c_op(OP_STATUS));
    wait_drained();
    expect_log({2'b11, 1'b1, 1'b0, 1'b1, 2'd1, 8'd8, 1'b0, 1'b0, 7'd0, 8'd0}, "STATUS running");
    send(c_lin(3));
    wait_drained();
    @(posedge clk);
    lin_alarm  <= 1'b1;
    lin_cnt    <= 7'd127;
    walk_stray <= 8'd255;
    walk_state <= 2'd2;
    @(posedge clk);
    send(c_op(OP_STATUS));
    wait_drained();
    expect_log({2'b11, 1'b1, 1'b0, 1'b1, 2'd2, 8'd8, 1'b1, 1'b1, 7'd127, 8'd255}, "STATUS levels");
    wait_quiet();
    // Random levels, frozen around each STATUS.
    env_random = 1'b1;
    status_spacing = 1'b1;
    run_len_min = 20;
    run_len_max = 80;
    rep_ready_pct = 50;
    for (int i = 0; i < 60; i++) begin
      if (i % 3 == 0) send(c_run(rnd(1, 255)));
      if (i % 5 == 0) send(c_lin(rnd(0, K_MAX)));
      send(c_op(OP_STATUS));
    end
    wait_quiet();
  endtask

  task automatic t_status_after_update();
    // STATUS right behind the command that changed what it reports.
    make_active_valid();  // B active, B validated, A not
    push_val(1'b1, 0, 0, 1);
    send(c_op(OP_VALIDATE));
    wait_quiet();
    gap_pct = 0;
    send(c_weight(0, 0, 1));
    send(c_op(OP_STATUS));
    wait_quiet();
    expect_log(32'hA000_0001, "VALIDATE A");
    expect_log(32'hE800_0000, "STATUS right after a write to A: VA cleared");
    send(c_lin(3));
    send(c_op(OP_STATUS));
    wait_quiet();
    expect_log(32'hE801_0000, "STATUS right after SET_LIN 3: armed");
    @(posedge clk);
    lin_alarm <= 1'b1;
    lin_cnt   <= 7'd5;
    @(posedge clk);
    send(c_lin(0));
    send(c_op(OP_STATUS));
    wait_quiet();
    expect_log(32'hE800_0000, "STATUS right after SET_LIN 0: disarmed, alarm and count cleared");
  endtask

  task automatic t_customer_example();
    customer_example();
    rep_ready_pct = 30;
    gap_pct = 40;
    apply_reset(3);
    customer_example();
  endtask

  task automatic t_backpressure();
    rep_ready_pct = 5;
    gap_pct = 0;
    for (int i = 0; i < 40; i++) begin
      send(32'hE000_0000 | i);
      send(c_op(OP_STATUS));
      send(c_run(0));
      send(c_op(OP_NOP));
    end
    wait_quiet();
    for (int i = 0; i < 40; i++) begin
      expect_log(32'h41E0_0000, "UNKNOWN_OP");
      expect_log(32'hC000_0000, "STATUS");
      expect_log(32'h42B0_0000, "RUN 0");
    end
  endtask

  task automatic t_reset_mid();
    // Reset during a VALIDATE pass.
    val_min = 30;
    val_max = 30;
    send(c_op(OP_VALIDATE));
    repeat (10) @(posedge clk);
    apply_reset(2);
    repeat (40) @(posedge clk);
    expect_log_empty("no report after reset");
    // Reset with a swap pending.
    val_min = 0;
    val_max = 3;
    push_val(1'b1, 0, 0, 3);
    send(c_op(OP_VALIDATE));
    wait_quiet();
    swap_hold = 1'b1;
    send(c_op(OP_SWAP));
    repeat (10) @(posedge clk);
    apply_reset(1);
    swap_hold = 1'b0;
    repeat (10) @(posedge clk);
    // Reset with an error word held by back-pressure.
    rep_ready_pct = 0;
    send(32'hF000_0000);
    repeat (10) @(posedge clk);
    apply_reset(3);
    rep_ready_pct = 100;
    // Reset during a RUN and a burst of writes.
    make_active_valid();
    run_len_min = 100;
    run_len_max = 100;
    send(c_run(5));
    for (int i = 0; i < 20; i++) send(c_node(0, i, 0, 1));
    repeat (12) @(posedge clk);
    apply_reset(2);
    wait_quiet();
    // Everything works again from the reset state.
    customer_example();
    // Random resets in random traffic.
    env_random = 1'b1;
    status_spacing = 1'b1;
    rep_ready_pct = 60;
    gap_pct = 20;
    idle_pct = 40;
    run_len_min = 5;
    run_len_max = 40;
    for (int round = 0; round < 20; round++) begin
      for (int i = 0; i < 40; i++) send(random_cmd());
      repeat (rnd(5, 120)) @(posedge clk);
      apply_reset(rnd(1, 4));
    end
  endtask

  task automatic t_random(int count);
    env_random = 1'b1;
    status_spacing = 1'b1;
    rep_ready_pct = rnd(30, 100);
    gap_pct = rnd(0, 50);
    idle_pct = rnd(10, 100);
    run_len_min = 2;
    run_len_max = rnd(5, 150);
    val_min = 0;
    val_max = NODES + 1;
    $display("random: rep_ready %0d%%, gaps %0d%%, walker idle %0d%%, run up to %0d cycles",
             rep_ready_pct, gap_pct, idle_pct, run_len_max);
    for (int i = 0; i < count; i++) begin
      send(random_cmd());
      while (cmd_q.size() > 8) @(posedge clk);
    end
    wait_quiet();
  endtask

  // ---------------------------------------------------------------- main
  longint max_cycles;
  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    repeat (max_cycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", max_cycles);
  end

  initial begin
    int count;
    cycle = 0;
    rst_n = 1'b0;
    rst_prev = 1'b1;
    cmd_valid = 1'b0;
    cmd_data = '0;
    manual = 1'b0;
    gap_pct = 0;
    rep_ready_pct = 100;
    idle_pct = 100;
    swap_hold = 1'b0;
    run_len_min = 3;
    run_len_max = 12;
    val_min = 0;
    val_max = 6;
    env_random = 1'b0;
    status_spacing = 1'b0;
    max_reopen = 0;
    n_probes = 0;
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=<name>");
    if (!$value$plusargs("count=%d", count)) count = 2000;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    case (test_name)
      "reset_state": t_reset_state();
      "throughput": t_throughput();
      "writes": t_writes();
      "unknown_op": t_unknown_op();
      "range": t_range();
      "active_bank": t_active_bank();
      "not_validated": t_not_validated();
      "validate": t_validate();
      "swap": t_swap();
      "run": t_run();
      "budget": t_budget();
      "lin": t_lin();
      "status": t_status();
      "status_after_update": t_status_after_update();
      "customer_example": t_customer_example();
      "backpressure": t_backpressure();
      "reset_mid": t_reset_mid();
      "random": t_random(count);
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    wait_drained();
    $display("commands taken per opcode: %p", n_taken);
    $display("accepted per opcode: %p", n_accept);
    $display("errors per reason: %p", n_err);
    $display("longest cmd_ready reopen after a report: %0d cycles", max_reopen);
    $display("%0d same-cycle independence probes", n_probes);
    $display("TEST PASSED %s", test_name);
    $finish;
  end
endmodule

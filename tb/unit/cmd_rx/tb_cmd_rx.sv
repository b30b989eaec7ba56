// tb_cmd_rx: unit bench of cmd_rx. It models tree_bank, validator, walker, lin_chk, period_tmr,
// trace_buf, irq_ctl and the result stream around the unit and checks every strobe, level, event
// and result word against a command-level reference model written from the specification
// (doc/spec.rst).
module tb_cmd_rx #(
    parameter int X_W = 2,
    parameter int Y_W = 2,
    parameter int NODES = 32,
    parameter int W_W = 4,
    parameter int M = 4,
    parameter int L = 2,
    parameter int K_MAX = 4,
    parameter int LABEL_W = 5,
    parameter int RUN_W = 8
);
  import tb_unit_pkg::*;
  import twig_seq_pkg::WROP_CLEAR;
  import twig_seq_pkg::WROP_WEIGHT;
  import twig_seq_pkg::WROP_YALPHA;
  import twig_seq_pkg::WROP_NODE;
  import twig_seq_pkg::WROP_BRANCH;

  localparam int NODE_W = $clog2(NODES);
  localparam int VAL_W = (NODE_W > LABEL_W) ? NODE_W : LABEL_W;
  localparam int SUM_W = $clog2(NODES * (2 ** W_W - 1) + 1);
  localparam int NRESP = 2 ** Y_W;
  localparam int NSYM = 2 ** X_W;
  localparam int MASK_W = M * K_MAX;
  localparam logic [SUM_W-1:0] BUDGET_RESET = '1;
  localparam int WATCHDOG_CYC = 400_000;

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
  localparam logic [3:0] OP_READ = 4'hE;
  localparam logic [3:0] OP_EXT = 4'hF;
  localparam logic [3:0] SUB_CLEAR_FAIL = 4'h0;
  localparam logic [3:0] SUB_LIN_TEST = 4'h1;
  localparam logic [3:0] SUB_TRACE_MODE = 4'h2;
  localparam logic [3:0] SUB_IRQ_MASK = 4'h3;
  localparam logic [3:0] SUB_IRQ_CLEAR = 4'h4;
  localparam logic [3:0] SUB_SET_PERIOD = 4'h5;
  localparam logic [3:0] SUB_READ_EXT = 4'h6;
  localparam int SUB_FIRST_UNKNOWN = 7;
  localparam int IRQ_BITS = 9;
  localparam int PERIOD_MIN = 64;
  localparam logic [23:0] PERIOD_RESET = 24'hFF_FFFF;
  localparam int XI_LAST = 8;
  localparam logic [3:0] R_PERIODIC = 4'd8;
  localparam logic [3:0] R_UNKNOWN = 4'd1;
  localparam logic [3:0] R_RANGE = 4'd2;
  localparam logic [3:0] R_ACTIVE = 4'd3;
  localparam logic [3:0] R_NOTVAL = 4'd4;
  localparam logic [3:0] R_BUSY = 4'd5;
  localparam logic [3:0] R_NOTREE = 4'd6;
  localparam logic [3:0] R_NOTARMED = 4'd7;
  localparam int NODE_IDX_W = NODE_W;
  localparam int STEP_W = $clog2(NODES + 1);
  localparam logic [3:0] VF_PARITY = 4'd5;
  localparam logic [3:0] VF_TABLE_PARITY = 4'd6;
  localparam logic [2:0] IT_LIN_K = 3'd0;
  localparam logic [2:0] IT_NODE = 3'd1;
  localparam logic [2:0] IT_BRANCH = 3'd2;
  localparam logic [2:0] IT_WEIGHT = 3'd3;
  localparam logic [2:0] IT_YALPHA = 3'd4;
  localparam logic [2:0] IT_BUDGET = 3'd5;
  localparam logic [2:0] IT_ROW_STAGED = 3'd6;
  localparam logic [2:0] IT_ROW_ACTIVE = 3'd7;
  localparam logic [1:0] K_NONE = 2'd0;
  localparam logic [1:0] K_CHILD = 2'd1;
  localparam logic [1:0] K_LEAF = 2'd2;

  // Latencies. Strobes, the commit request and the READ request: registered, in the cycle after
  // the word (spec, "Command flow"). swap_req: from the cycle after SWAP (spec, SWAP timing
  // diagram). cmd_ready after swap_ack or commit_ack: the next cycle (spec, timing diagrams).
  // The others are bench bounds where the specification gives no figure.
  localparam int STROBE_LAT = 1;
  localparam int BUDGET_LAT = 2;
  localparam int REP_LAT = 4;
  localparam int REOPEN_LAT = 2;

  // ---------------------------------------------------------------- clock, reset, DUT
  tb_clk_rst_if #(.WATCHDOG_CYC(WATCHDOG_CYC)) cr ();
  logic clk;
  logic rst_n;
  assign clk   = cr.clk;
  assign rst_n = cr.rst_n;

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
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W)
  ) val_if ();
  ctl_walk_if #(
      .NODES(NODES),
      .W_W  (W_W),
      .RUN_W(RUN_W)
  ) walk_if ();
  ctl_lin_if #(
      .M(M),
      .L(L),
      .K_MAX(K_MAX)
  ) lin_if ();
  word_stream_if rep_if ();
  ctl_per_if #(.RUN_W(RUN_W)) per_if ();
  ctl_trace_if #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W),
      .RUN_W(RUN_W)
  ) trace_if ();
  ctl_irq_if irq_if ();
  irq_evt_if evt_if ();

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
      .per(per_if.ctl),
      .trace(trace_if.ctl),
      .irq(irq_if.ctl),
      .evt(evt_if.cmd),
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
  int perr_pct;  // validator model: probability of each parity-error bit of a READ answer
  int hold_pct;  // lin_chk model: probability a commit is not acknowledged in a cycle
  int hold_left;  // lin_chk model: cycles of the next commit request without acknowledge
  bit env_random;  // walker and lin_chk levels for STATUS change at random
  bit status_spacing;  // host idles before STATUS and READ
  bit manual;  // the test process drives cmd_valid/cmd_data itself
  int be_force_at;  // walker model: bank_err_evt high in this cycle
  int nok_force_at;  // walker model: a non-OK verdict sets fail, visible in this cycle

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

  function automatic bit is_report_cmd(logic [31:0] word);
    return (word[31:28] == OP_STATUS) || (word[31:28] == OP_READ) ||
        (word[31:28] == OP_EXT && word[27:24] == SUB_READ_EXT);
  endfunction

  // ---------------------------------------------------------------- host
  logic [31:0] cmd_q[$];
  logic freeze_env;
  logic report_out;  // a STATUS or READ is taken and its word not yet (set by the monitor)
  int idle_run;

  always @(posedge clk) begin : host
    logic v;
    logic took_report;
    if (!manual) begin
      v = cmd_valid;
      took_report = 1'b0;
      if (!rst_n) begin
        v = 1'b0;
      end else if (v && cmd_ready) begin
        took_report = is_report_cmd(cmd_q[0]);
        void'(cmd_q.pop_front());
        v = 1'b0;
      end
      if (rst_n && !v && cmd_q.size() > 0 && rnd(0, 99) >= gap_pct) begin
        v = 1'b1;
        if (status_spacing && is_report_cmd(cmd_q[0]) && idle_run < 5) v = 1'b0;
      end
      idle_run   <= v ? 0 : idle_run + 1;
      cmd_valid  <= v;
      cmd_data   <= v ? cmd_q[0] : $urandom();
      // While a STATUS or READ waits or runs, the environment holds still, so that its word has
      // one right value.
      freeze_env <= took_report || report_out || (cmd_q.size() > 0 && is_report_cmd(cmd_q[0]));
    end else begin
      freeze_env <= report_out;
    end
  end

  // ---------------------------------------------------------------- result side
  logic rep_ready;
  assign rep_if.ready = rep_ready;
  always @(posedge clk) rep_ready <= (rnd(0, 99) < rep_ready_pct);

  // cmd_ready and the strobes come from registers: between the edges, change the host's word,
  // rep.ready and commit_ack and look again.
  int   n_probes;
  logic lin_hold;
  always @(posedge clk) begin : comb_probe
    logic [18:0] before_flip;
    logic keep_valid;
    logic [31:0] keep_data;
    logic keep_ready;
    logic keep_hold;
    if (rst_n) begin
      #2;
      before_flip = {
        cmd_ready,
        bank_if.wr_valid,
        walk_if.run_start,
        walk_if.run_abort,
        walk_if.fail_clr,
        lin_if.row_wr,
        lin_if.commit,
        lin_if.inj_arm,
        val_if.start,
        val_if.rd_req,
        bank_if.swap_req,
        rep_if.valid,
        (rep_if.valid ? ^rep_if.data : 1'b0),
        trace_if.mode_wr,
        irq_if.mask_wr,
        irq_if.clr,
        per_if.period_wr,
        per_if.arm,
        per_if.abort
      };
      keep_valid = cmd_valid;
      keep_data = cmd_data;
      keep_ready = rep_ready;
      keep_hold = lin_hold;
      cmd_valid = !keep_valid;
      cmd_data = $urandom();
      rep_ready = !keep_ready;
      lin_hold = !keep_hold;
      #1;
      if (before_flip !== {cmd_ready, bank_if.wr_valid, walk_if.run_start, walk_if.run_abort,
                           walk_if.fail_clr, lin_if.row_wr, lin_if.commit, lin_if.inj_arm,
                           val_if.start, val_if.rd_req, bank_if.swap_req, rep_if.valid,
                           (rep_if.valid ? ^rep_if.data : 1'b0), trace_if.mode_wr,
                           irq_if.mask_wr, irq_if.clr, per_if.period_wr, per_if.arm,
                           per_if.abort})
        error("cmd_ready, a strobe or the word follows an input in the same cycle");
      cmd_valid = keep_valid;
      cmd_data  = keep_data;
      rep_ready = keep_ready;
      lin_hold  = keep_hold;
      n_probes++;
    end
  end

  // ---------------------------------------------------------------- tree_bank model
  // Contents of both banks as tree_bank stores them (spec, "Storage"), the validated flags with
  // their same-edge rules (spec, "tree_bank"), and the swap.
  logic bank_active;
  logic [1:0] bank_valid;
  logic walk_idle;
  logic hdr_used[2][NODES];
  logic hdr_sync[2][NODES];
  logic [X_W-1:0] hdr_sym[2][NODES];
  logic [1:0] br_kind[2][NODES][NRESP];
  logic [VAL_W-1:0] br_value[2][NODES][NRESP];
  logic [W_W-1:0] sym_weight[2][NSYM];
  logic [NRESP-1:0] yalpha[2];
  assign bank_if.active_bank = bank_active;
  assign bank_if.validated = bank_valid;
  assign bank_if.swap_ack = bank_if.swap_req && walk_idle;

  always @(posedge clk) begin : tree_bank_model
    logic wb;
    walk_idle <= !swap_hold && (rnd(0, 99) < idle_pct);
    if (!rst_n) begin
      bank_active <= 1'b0;
      bank_valid  <= 2'b00;
      for (int b = 0; b < 2; b++) begin
        for (int n = 0; n < NODES; n++) begin
          hdr_used[b][n] <= 1'b0;
          hdr_sync[b][n] <= 1'b0;
          hdr_sym[b][n]  <= '0;
        end
        for (int s = 0; s < NSYM; s++) sym_weight[b][s] <= '0;
        yalpha[b] <= '0;
      end
    end else begin
      if (val_if.done) begin
        if (!val_if.pass) bank_valid[val_if.bank] <= 1'b0;
        else if (val_if.bank != bank_active) bank_valid[val_if.bank] <= 1'b1;
      end
      if (walk_if.bank_err_evt) bank_valid[bank_active] <= 1'b0;
      if (bank_if.wr_valid) begin
        wb = bank_if.wr_bank;
        if (wb == bank_active) error($sformatf("write strobe names the active bank %0d", wb));
        bank_valid[wb] <= 1'b0;
        case (bank_if.wr_op)
          WROP_CLEAR: begin
            for (int n = 0; n < NODES; n++) begin
              hdr_used[wb][n] <= 1'b0;
              hdr_sync[wb][n] <= 1'b0;
              hdr_sym[wb][n]  <= '0;
            end
            for (int s = 0; s < NSYM; s++) sym_weight[wb][s] <= '0;
            yalpha[wb] <= '0;
          end
          WROP_WEIGHT: sym_weight[wb][bank_if.wr_sym] <= bank_if.wr_weight;
          WROP_YALPHA: yalpha[wb] <= bank_if.wr_yalpha;
          WROP_NODE: begin
            hdr_used[wb][bank_if.wr_node] <= 1'b1;
            hdr_sync[wb][bank_if.wr_node] <= bank_if.wr_sync;
            hdr_sym[wb][bank_if.wr_node]  <= bank_if.wr_sym;
            for (int y = 0; y < NRESP; y++) begin
              br_kind[wb][bank_if.wr_node][y]  <= K_NONE;
              br_value[wb][bank_if.wr_node][y] <= '0;
            end
          end
          WROP_BRANCH: begin
            br_kind[wb][bank_if.wr_node][bank_if.wr_resp] <= bank_if.wr_kind;
            br_value[wb][bank_if.wr_node][bank_if.wr_resp] <=
                (bank_if.wr_kind == K_NONE) ? '0 : bank_if.wr_value;
          end
          default: error($sformatf("write op %0d is not a WROP code", bank_if.wr_op));
        endcase
      end
      if (bank_if.swap_req && bank_if.swap_ack) bank_active <= !bank_active;
    end
  end

  // ---------------------------------------------------------------- validator model
  logic val_done;
  logic val_pass;
  logic val_bank;
  logic val_recheck;
  logic [3:0] val_reason;
  logic [NODE_W-1:0] val_node;
  logic [SUM_W-1:0] val_weight;
  bit val_busy;
  int val_wait;
  logic [SUM_W-1:0] val_budget_l;
  val_result_t val_cur;
  logic val_cur_bank;
  logic val_cur_recheck;
  assign val_if.done    = val_done;
  assign val_if.pass    = val_pass;
  assign val_if.bank    = val_bank;
  assign val_if.recheck = val_recheck;
  assign val_if.reason  = val_reason;
  assign val_if.node    = val_node;
  assign val_if.weight  = val_weight;

  logic rd_ack;
  logic rd_used;
  logic rd_sync;
  logic [X_W-1:0] rd_node_sym;
  logic rd_hdr_perr;
  logic [1:0] rd_kind;
  logic [VAL_W-1:0] rd_value;
  logic rd_br_perr;
  logic [W_W-1:0] rd_weight;
  logic rd_weight_perr;
  logic [NRESP-1:0] rd_yalpha;
  logic rd_yalpha_perr;
  assign val_if.rd_ack = rd_ack;
  assign val_if.rd_used = rd_used;
  assign val_if.rd_sync = rd_sync;
  assign val_if.rd_node_sym = rd_node_sym;
  assign val_if.rd_hdr_perr = rd_hdr_perr;
  assign val_if.rd_kind = rd_kind;
  assign val_if.rd_value = rd_value;
  assign val_if.rd_br_perr = rd_br_perr;
  assign val_if.rd_weight = rd_weight;
  assign val_if.rd_weight_perr = rd_weight_perr;
  assign val_if.rd_yalpha = rd_yalpha;
  assign val_if.rd_yalpha_perr = rd_yalpha_perr;

  function automatic val_result_t random_val_result(logic [SUM_W-1:0] budget);
    val_result_t res;
    res.pass   = (rnd(0, 99) < 60);
    res.reason = 4'd0;
    res.node   = '0;
    res.weight = '0;
    if (res.pass) begin
      res.weight = SUM_W'(rnd(0, budget));
    end else begin
      res.reason = 4'(rnd(1, 6));
      if (res.reason == 4'd4 && budget == BUDGET_RESET) res.reason = 4'd3;
      if (res.reason == 4'd1 || res.reason == 4'd2 || res.reason == 4'd5)
        res.node = NODE_W'(rnd(0, NODES - 1));
      if (res.reason == 4'd4) res.weight = SUM_W'(rnd(budget + 1, 2 ** SUM_W - 1));
    end
    return res;
  endfunction

  always @(posedge clk) begin : validator_model
    // Outside done and rd_ack the result lines carry noise: they may only be read then.
    val_done <= 1'b0;
    val_pass <= 1'($urandom());
    val_bank <= 1'($urandom());
    val_recheck <= 1'($urandom());
    val_reason <= 4'($urandom());
    val_node <= NODE_W'($urandom());
    val_weight <= SUM_W'($urandom());
    rd_ack <= 1'b0;
    rd_used <= 1'($urandom());
    rd_sync <= 1'($urandom());
    rd_node_sym <= X_W'($urandom());
    rd_hdr_perr <= 1'($urandom());
    rd_kind <= 2'($urandom());
    rd_value <= VAL_W'($urandom());
    rd_br_perr <= 1'($urandom());
    rd_weight <= W_W'($urandom());
    rd_weight_perr <= 1'($urandom());
    rd_yalpha <= NRESP'($urandom());
    rd_yalpha_perr <= 1'($urandom());
    if (!rst_n) begin
      val_busy = 1'b0;
    end else begin
      if (val_if.rd_req) begin
        if (val_busy || val_if.start) error("READ request while the validator is not idle");
        // The registered answer of the read port, one cycle after the request.
        rd_ack <= 1'b1;
        rd_used <= hdr_used[val_if.rd_bank][val_if.rd_node];
        rd_sync <= hdr_sync[val_if.rd_bank][val_if.rd_node];
        rd_node_sym <= hdr_sym[val_if.rd_bank][val_if.rd_node];
        rd_kind <= br_kind[val_if.rd_bank][val_if.rd_node][val_if.rd_resp];
        rd_value <= br_value[val_if.rd_bank][val_if.rd_node][val_if.rd_resp];
        rd_weight <= sym_weight[val_if.rd_bank][val_if.rd_sym];
        rd_yalpha <= yalpha[val_if.rd_bank];
        rd_hdr_perr <= (rnd(0, 99) < perr_pct);
        rd_br_perr <= (rnd(0, 99) < perr_pct);
        rd_weight_perr <= (rnd(0, 99) < perr_pct);
        rd_yalpha_perr <= (rnd(0, 99) < perr_pct);
      end
      if (val_if.start) begin
        if (val_busy) error("validator start while a pass is running");
        val_busy = 1'b1;
        val_budget_l = val_if.budget;
        val_wait = rnd(val_min, val_max);
        val_cur = (val_res_q.size() > 0) ? val_res_q.pop_front() : random_val_result(val_if.budget);
        // The bank to check is resolved from the pointer in the cycle of start.
        val_cur_bank = val_if.start_active ? bank_active : !bank_active;
        val_cur_recheck = val_if.start_active;
      end else if (val_busy) begin
        if (val_if.budget != val_budget_l) error("val.budget changed during a VALIDATE pass");
      end
      if (val_busy) begin
        if (val_wait == 0) begin
          val_done <= 1'b1;
          val_pass <= val_cur.pass;
          val_bank <= val_cur_bank;
          val_recheck <= val_cur_recheck;
          val_reason <= val_cur.reason;
          val_node <= val_cur.node;
          val_weight <= val_cur.weight;
          val_busy = 1'b0;
        end else begin
          val_wait--;
        end
      end
    end
  end

  // ---------------------------------------------------------------- walker model
  logic walk_busy;
  logic [1:0] walk_state;
  logic [RUN_W-1:0] walk_rep;
  logic [6:0] walk_stray;
  logic walk_fail;
  logic walk_be_evt;
  int walk_remain;
  assign walk_if.busy = walk_busy;
  assign walk_if.state = walk_state;
  assign walk_if.repeats_left = walk_rep;
  assign walk_if.stray_count = walk_stray;
  assign walk_if.fail = walk_fail;
  assign walk_if.bank_err_evt = walk_be_evt;

  always @(posedge clk) begin : walker_model
    bit be;
    bit be_forced;
    bit nok;
    walk_be_evt <= 1'b0;
    if (!rst_n) begin
      walk_busy  <= 1'b0;
      walk_state <= 2'd0;
      walk_rep   <= '0;
      walk_stray <= '0;
      walk_fail  <= 1'b0;
      walk_remain = 0;
    end else begin
      // Directed events leave the RUN alone; random bank errors end it as the walker would.
      be_forced = (cycle_now + 1 == be_force_at);
      nok = (cycle_now + 1 == nok_force_at);
      be = 1'b0;
      if (env_random && !freeze_env && walk_busy && !walk_if.run_start) begin
        if (rnd(0, 999) < 8) be = 1'b1;
        else if (rnd(0, 99) < 3) nok = 1'b1;
      end
      if (walk_if.run_start) begin
        if (walk_busy) error("run_start while the walker is busy");
        walk_busy  <= 1'b1;
        walk_state <= 2'd1;
        walk_rep   <= walk_if.run_count - 1'b1;
        walk_remain = rnd(run_len_min, run_len_max);
      end else if (walk_busy && !freeze_env) begin
        if (walk_if.run_abort || be) begin
          walk_rep <= '0;
          if (walk_remain > 2) walk_remain = 2;
        end
        walk_remain--;
        if (walk_remain <= 0) begin
          walk_busy  <= 1'b0;
          walk_state <= 2'd0;
          walk_rep   <= '0;
        end else if (env_random) begin
          walk_state <= 2'(rnd(1, 3));
          if (walk_rep > 0 && rnd(0, 9) == 0 && !be) walk_rep <= walk_rep - 1'b1;
        end
      end
      // fail: a non-OK verdict at the same edge as the clear keeps it high (spec, "walker").
      if (be || be_forced) begin
        walk_be_evt <= 1'b1;
        walk_fail   <= 1'b1;
      end else if (nok) begin
        walk_fail <= 1'b1;
      end else if (walk_if.fail_clr) begin
        walk_fail <= 1'b0;
      end
      if (env_random && !freeze_env && rnd(0, 99) < 4 && walk_stray != 7'h7F)
        walk_stray <= walk_stray + 1'b1;
    end
  end

  // ---------------------------------------------------------------- lin_chk model
  logic [MASK_W-1:0] lin_staged[L];
  logic [MASK_W-1:0] lin_active[L];
  logic [3:0] lin_k;
  logic lin_alarm;
  logic [5:0] lin_cnt;
  logic lin_inj;
  logic [L-1:0] lin_inj_bits;

  // Window positions d >= k of a committed row are not used and read 0 (spec, "Result words").
  function automatic logic [MASK_W-1:0] k_mask(logic [3:0] k);
    logic [MASK_W-1:0] mask;
    mask = '0;
    for (int d = 0; d < K_MAX; d++) if (d < int'(k)) mask[d*M+:M] = '1;
    return mask;
  endfunction

  function automatic logic [MASK_W-1:0] staged_row(logic [2:0] row);
    return (int'(row) < L) ? lin_staged[row] : '0;
  endfunction

  function automatic logic [MASK_W-1:0] active_row(logic [2:0] row);
    return (int'(row) < L) ? (lin_active[row] & k_mask(lin_k)) : '0;
  endfunction

  assign lin_if.armed = (lin_k != 4'd0);
  assign lin_if.alarm = lin_alarm;
  assign lin_if.mismatch_count = lin_cnt;
  assign lin_if.order_k = lin_k;
  assign lin_if.inj_armed = lin_inj;
  assign lin_if.inj_pending_bits = lin_inj_bits;
  assign lin_if.commit_ack = lin_if.commit && !lin_hold;
  assign lin_if.rd_staged_mask = staged_row(lin_if.rd_row);
  assign lin_if.rd_active_mask = active_row(lin_if.rd_row);

  always @(posedge clk) begin : lin_model
    if (!rst_n) begin
      lin_k <= '0;
      lin_alarm <= 1'b0;
      lin_cnt <= '0;
      lin_inj <= 1'b0;
      lin_inj_bits <= '0;
      lin_hold <= 1'b0;
      for (int i = 0; i < L; i++) begin
        lin_staged[i] <= '0;
        lin_active[i] <= '0;
      end
    end else begin
      if (lin_if.commit && hold_left > 0) hold_left--;
      lin_hold <= (hold_left > 0) || (rnd(0, 99) < hold_pct);
      if (lin_if.row_wr) lin_staged[lin_if.row_idx] <= lin_if.row_mask;
      if (lin_if.inj_arm) begin
        lin_inj <= 1'b1;
        lin_inj_bits <= lin_if.inj_bits;
      end
      if (lin_if.commit && lin_if.commit_ack) begin
        for (int i = 0; i < L; i++) lin_active[i] <= lin_staged[i];
        lin_k <= lin_if.commit_k;
        lin_alarm <= 1'b0;
        lin_cnt <= '0;
        lin_inj <= 1'b0;
        lin_inj_bits <= '0;
      end else if (env_random && !freeze_env && lin_k != 0) begin
        if (rnd(0, 99) < 3) begin
          lin_alarm <= 1'b1;
          if (lin_alarm && lin_cnt != 6'd63) lin_cnt <= lin_cnt + 1'b1;
        end
        if (lin_inj && !lin_if.inj_arm && rnd(0, 99) < 5) begin
          lin_inj <= 1'b0;
          lin_inj_bits <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------- period_tmr model
  // The period register and the arm as the strobes set them; while the environment is not
  // frozen the check may end on its own (a cut RUN) and the counters and pending move.
  logic [23:0] per_period;
  logic per_active;
  logic per_pending;
  logic per_stop;
  logic [RUN_W-1:0] per_count;
  logic [23:0] per_done;
  logic [23:0] per_failed;
  logic [23:0] per_over;
  assign per_if.active = per_active;
  assign per_if.pending = per_pending;
  assign per_if.stop = per_stop;
  assign per_if.count = per_count;
  assign per_if.period_q = per_period;
  assign per_if.periods_done = per_done;
  assign per_if.periods_failed = per_failed;
  assign per_if.overruns = per_over;
  int per_end_pm;  // per mille per cycle: the active check ends on its own

  always @(posedge clk) begin : period_model
    if (!rst_n) begin
      per_period <= PERIOD_RESET;
      per_active <= 1'b0;
      per_pending <= 1'b0;
      per_stop <= 1'b0;
      per_count <= '0;
      per_done <= '0;
      per_failed <= '0;
      per_over <= '0;
    end else begin
      if (per_if.period_wr) per_period <= per_if.period;
      if (per_if.arm) begin
        if (per_active) error("arm while a periodic check is active");
        per_active <= 1'b1;
        per_stop   <= per_if.arm_stop;
        per_count  <= per_if.arm_count;
      end else if (per_if.abort) begin
        per_active  <= 1'b0;
        per_pending <= 1'b0;
      end else if (env_random && !freeze_env && per_active) begin
        if (rnd(0, 999) < per_end_pm) begin
          per_active  <= 1'b0;
          per_pending <= 1'b0;
        end else if (rnd(0, 99) < 5) begin
          per_pending <= !per_pending;
        end
      end
      if (env_random && !freeze_env) begin
        if (rnd(0, 99) < 5) per_done <= per_done + 24'(rnd(1, 3));
        if (rnd(0, 99) < 3) per_failed <= 24'($urandom());
        if (rnd(0, 99) < 3) per_over <= 24'($urandom());
      end
    end
  end

  // ---------------------------------------------------------------- trace_buf model
  // mode_wr sets the mode and re-arms; kept traces appear at random while not frozen. The view
  // is combinational on rd_index, as trace_buf's, and all zero while no trace is kept.
  typedef struct packed {
    logic [NODE_W-1:0] node;
    logic [X_W-1:0] x;
    logic [Y_W-1:0] y;
    logic has_y;
  } tr_entry_t;
  logic [1:0] tr_mode;
  logic tr_kept;
  logic tr_frozen;
  logic tr_recording;
  logic [1:0] tr_seq;
  logic [2:0] tr_status;
  logic [VAL_W-1:0] tr_leaf;
  logic [SUM_W-1:0] tr_sum;
  logic [STEP_W-1:0] tr_len;
  logic [RUN_W-1:0] tr_index;
  tr_entry_t tr_entries[NODES];
  int tr_keep_pm;

  function automatic tr_entry_t tr_view(logic [NODE_W-1:0] index);
    return tr_entries[index];
  endfunction

  assign trace_if.mode_q = tr_mode;
  assign trace_if.kept = tr_kept;
  assign trace_if.frozen = tr_frozen;
  assign trace_if.recording = tr_recording;
  assign trace_if.seq = tr_kept ? tr_seq : 2'd0;
  assign trace_if.hdr_status = tr_kept ? tr_status : '0;
  assign trace_if.hdr_leaf = tr_kept ? tr_leaf : '0;
  assign trace_if.hdr_weight_sum = tr_kept ? tr_sum : '0;
  assign trace_if.hdr_length = tr_kept ? tr_len : '0;
  assign trace_if.hdr_index = tr_kept ? tr_index : '0;
  assign trace_if.entry_valid = tr_kept && (int'(trace_if.rd_index) < int'(tr_len));
  // An entry shows only below the kept length, 0 otherwise, as the header does while no trace is
  // kept: the interface's share of the all-zero READ_EXT words (spec, "Result words").
  assign trace_if.entry_node = trace_if.entry_valid ? tr_view(trace_if.rd_index).node : '0;
  assign trace_if.entry_x = trace_if.entry_valid ? tr_view(trace_if.rd_index).x : '0;
  assign trace_if.entry_y = trace_if.entry_valid ? tr_view(trace_if.rd_index).y : '0;
  assign trace_if.entry_has_y = trace_if.entry_valid ? tr_view(trace_if.rd_index).has_y : '0;

  always @(posedge clk) begin : trace_model
    if (!rst_n) begin
      tr_mode <= 2'd0;
      tr_kept <= 1'b0;
      tr_frozen <= 1'b0;
      tr_recording <= 1'b0;
      tr_seq <= '0;
    end else begin
      if (trace_if.mode_wr) begin
        tr_mode   <= trace_if.mode;
        tr_kept   <= 1'b0;
        tr_frozen <= 1'b0;
      end else if (env_random && !freeze_env) begin
        if (rnd(0, 99) < 10) tr_recording <= !tr_recording;
        if (!tr_frozen && tr_mode != 2'd0 && rnd(0, 999) < tr_keep_pm) begin
          tr_kept <= 1'b1;
          tr_frozen <= (tr_mode == 2'd1);
          tr_seq <= tr_seq + 1'b1;
          tr_status <= 3'($urandom());
          tr_leaf <= VAL_W'($urandom());
          tr_sum <= SUM_W'($urandom());
          tr_len <= STEP_W'(rnd(0, NODES));
          tr_index <= RUN_W'($urandom());
          for (int i = 0; i < NODES; i++) tr_entries[i] <= tr_entry_t'($urandom());
        end
      end
    end
  end

  // ---------------------------------------------------------------- irq_ctl model
  logic [IRQ_BITS-1:0] irq_status;
  logic [IRQ_BITS-1:0] irq_mask;
  logic irq_out;
  assign irq_if.status_q = irq_status;
  assign irq_if.mask_q = irq_mask;
  assign irq_if.irq = irq_out;

  always @(posedge clk) begin : irq_model
    logic [IRQ_BITS-1:0] next_status;
    logic [IRQ_BITS-1:0] next_mask;
    if (!rst_n) begin
      irq_status <= '0;
      irq_mask <= '0;
      irq_out <= 1'b0;
    end else begin
      next_status = irq_status;
      next_mask   = irq_mask;
      if (irq_if.clr) next_status = next_status & ~irq_if.clr_bits;
      if (irq_if.mask_wr) next_mask = irq_if.mask;
      if (env_random && !freeze_env && rnd(0, 99) < 10)
        next_status = next_status | (IRQ_BITS'(1) << rnd(0, IRQ_BITS - 1));
      irq_status <= next_status;
      irq_mask <= next_mask;
      irq_out <= |(next_status & next_mask);
    end
  end

  // ---------------------------------------------------------------- result word layouts
  // Built here from the diagrams of the specification ("Result words"), bit by bit.
  function automatic logic [31:0] w_err(logic [3:0] reason, logic [3:0] opc, logic [3:0] sub);
    return {2'b01, 2'b00, reason, opc, sub, 16'd0};
  endfunction
  function automatic logic [31:0] w_val(logic pass, logic bk, logic rc, logic [3:0] reason,
                                        int node, int weight);
    return {2'b10, 3'd0, pass, bk, rc, reason, 2'b00, 5'(node), 13'(weight)};
  endfunction
  function automatic logic [31:0] w_status(logic ab, logic va, logic vb, logic [1:0] ws,
                                           int repeats, logic la, logic al, logic fl, logic be,
                                           int lincnt, int stray);
    return {2'b11, ab, va, vb, ws, 8'(repeats), la, al, fl, be, 6'(lincnt), 7'(stray)};
  endfunction
  function automatic logic [31:0] w_rnode(logic bk, logic perr, int node, logic used, logic sync,
                                          int x);
    return {2'b10, 3'd1, bk, perr, 4'd0, 5'(node), 7'd0, used, 3'd0, sync, 4'(x)};
  endfunction
  function automatic logic [31:0] w_rbranch(logic bk, logic perr, int node, int y, int kind,
                                            int value);
    return {2'b10, 3'd2, bk, perr, 4'd0, 5'(node), 4'(y), 2'd0, 2'(kind), 8'(value)};
  endfunction
  function automatic logic [31:0] w_rweight(logic bk, logic perr, int x, int w);
    return {2'b10, 3'd3, bk, perr, 13'd0, 4'(x), 8'(w)};
  endfunction
  function automatic logic [31:0] w_ryalpha(logic bk, logic perr, int set);
    return {2'b10, 3'd4, bk, perr, 9'd0, 16'(set)};
  endfunction
  function automatic logic [31:0] w_rbudget(int budget);
    return {2'b10, 3'd5, 3'd0, 8'd0, 16'(budget)};
  endfunction
  function automatic logic [31:0] w_rlink(int bits, logic armed, int k);
    return {2'b10, 3'd5, 3'd1, 8'(bits), 7'd0, armed, 4'd0, 4'(k)};
  endfunction
  function automatic logic [31:0] w_rrow(logic active, int row, logic [23:0] mask);
    return {2'b10, active ? 3'd7 : 3'd6, 3'(row), mask};
  endfunction

  // Extended reports (READ_EXT): type 1, sub-type 1, item, payload.
  function automatic logic [31:0] w_ext(int item, logic [23:0] payload);
    return {2'b01, 2'b01, 4'(item), payload};
  endfunction
  function automatic logic [23:0] x_hdr(logic [1:0] mode, logic kept, logic frozen, logic [1:0] seq,
                                        logic [2:0] status, int index, int length);
    return {mode, kept, frozen, seq, status, 8'(index), 1'b0, 6'(length)};
  endfunction
  function automatic logic [23:0] x_verdict(int leaf, logic [1:0] seq, int weight_sum);
    return {8'(leaf), seq, 1'b0, 13'(weight_sum)};
  endfunction
  function automatic logic [23:0] x_entry(logic [1:0] seq, logic valid, int node, int index,
                                          logic has_y, int y, int x);
    return {seq, valid, 5'(node), 1'b0, 5'(index), 1'b0, has_y, 4'(y), 4'(x)};
  endfunction
  function automatic logic [23:0] x_irq(logic irq, logic [8:0] mask, logic [8:0] status);
    return {irq, 2'b00, mask, 3'b000, status};
  endfunction
  function automatic logic [23:0] x_state2(logic active, logic pending, logic stop,
                                           logic [1:0] mode, logic kept, logic frozen,
                                           logic recording, int count);
    return {active, pending, stop, mode, kept, frozen, recording, 8'd0, 8'(count)};
  endfunction

  // ---------------------------------------------------------------- reference model, monitor
  typedef enum int {
    EF_WR = 0,
    EF_ROW = 1,
    EF_COMMIT = 2,
    EF_RUN = 3,
    EF_ABORT = 4,
    EF_VSTART = 5,
    EF_SWAP = 6,
    EF_BUDGET = 7,
    EF_FCLR = 8,
    EF_INJ = 9,
    EF_RDREQ = 10,
    EF_MODE = 11,
    EF_MASK = 12,
    EF_CLR = 13,
    EF_PERIOD = 14
  } ef_kind_e;
  localparam int EF_N = 15;

  typedef struct packed {
    int seq;
    int take;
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
    logic quiet;
    logic active;
    logic [SUM_W-1:0] budget;
    logic [L-1:0] inj;
    logic [2:0] item;
    logic periodic;
    logic stop;
    logic [1:0] mode;
    logic [IRQ_BITS-1:0] irqbits;
    logic [23:0] period;
  } effect_t;

  typedef enum int {
    S_NONE,
    S_REP,
    S_VAL,
    S_SWAP,
    S_COMMIT
  } stall_e;

  // A READ or STATUS in progress: its word is built from the data of the cycle after it was
  // taken (every earlier command's strobe has acted by then), or from the read port's answer.
  typedef struct packed {
    logic [31:0] word;
    int take;
    logic [SUM_W-1:0] budget;
    logic bank_item;
  } report_cmd_t;

  effect_t exq[EF_N][$];
  logic [31:0] exp_rep[$];
  logic [31:0] exp_rep_mask[$];  // the bits of each expected word that the specification fixes
  int exp_rep_due;
  bit exp_rep_seen;
  logic [31:0] rep_log[$];  // every report word taken, for the directed tests' literal checks

  // Command-level state of the reference model.
  logic m_active;
  logic [1:0] m_valid;
  logic [SUM_W-1:0] m_budget;
  logic m_armed;
  logic m_be;  // the sticky bank-error bit of STATUS
  bit m_run_pending;
  bit m_arm_pending;  // a periodic RUN taken, period_tmr's active not yet seen
  int seq;

  stall_e stall_kind;
  int stall_from;
  bit reopen_pending;
  int reopen_by;
  int release_cycle;
  int max_reopen;
  bit swap_active;
  bit swap_ack_prev;
  logic swap_req_prev;
  bit commit_active;
  bit commit_ack_prev;
  logic [3:0] commit_k_held;
  int commit_wait_max;
  logic [SUM_W-1:0] budget_prev;
  bit rep_hold_prev;
  logic [31:0] rep_data_prev;
  logic rst_prev;
  bit rc_pending;  // a STATUS or READ waits for its word to be built
  report_cmd_t rc_cur;
  bit report_taken_pending;  // a STATUS or READ word not yet taken
  int n_taken[16];
  int n_err[8];
  int n_accept[16];
  int n_read[8];
  int n_sub_err[16];
  int n_xread[16];
  int n_error_evt;
  int n_periodic_err;
  bit new_err_word;
  int err_balance;
  bit strict_error_evt;
  logic sb_quiet;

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
    ef.take = cycle_now;
    return ef;
  endfunction

  function automatic void push(int kind, effect_t ef);
    exq[kind].push_back(ef);
  endfunction

  function automatic void expect_rep(logic [31:0] word, logic [31:0] mask = '1);
    exp_rep.push_back(word);
    exp_rep_mask.push_back(mask);
    exp_rep_due  = cycle_now + REP_LAT;
    exp_rep_seen = 1'b0;
  endfunction

  function automatic void reject(logic [3:0] reason, logic [31:0] word);
    logic [3:0] opc;
    opc = word[31:28];
    n_err[reason]++;
    if (opc == OP_EXT) n_sub_err[word[27:24]]++;
    expect_rep(w_err(reason, opc, (opc == OP_EXT) ? word[27:24] : 4'd0));
    stall_kind = S_REP;
    stall_from = cycle_now + 1;
  endfunction

  function automatic bit read_uses_bank(logic [2:0] item);
    return item == IT_NODE || item == IT_BRANCH || item == IT_WEIGHT || item == IT_YALPHA;
  endfunction

  // Decodes one taken word against the command-level state (spec, "Command encoding",
  // "Code tables", "Error policy"): the first failing check names the reason; an accepted
  // command queues the strobes it must cause.
  function automatic void take_command(logic [31:0] word);
    logic [3:0] opc;
    logic [3:0] sub;
    logic bk;
    effect_t ef;
    bit busy_eff;
    bit periodic_eff;
    logic [23:0] period;
    logic [15:0] irqbits;
    logic [3:0] xitem;
    logic [4:0] tindex;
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
    logic [2:0] item;
    opc = word[31:28];
    sub = word[27:24];
    bk  = word[27];
    seq++;
    n_taken[opc]++;
    ef = new_effect();
    busy_eff = m_run_pending || walk_if.busy;
    periodic_eff = m_arm_pending || per_if.active;
    case (opc)
      OP_NOP: n_accept[opc]++;
      OP_CLEAR: begin
        if (bk == m_active) reject(R_ACTIVE, word);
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
        if (x >= NSYM || w8 >= 2 ** W_W) reject(R_RANGE, word);
        else if (bk == m_active) reject(R_ACTIVE, word);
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
        if ((set >> NRESP) != 0) reject(R_RANGE, word);
        else if (bk == m_active) reject(R_ACTIVE, word);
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
        if (node >= NODES || x >= NSYM) reject(R_RANGE, word);
        else if (bk == m_active) reject(R_ACTIVE, word);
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
          reject(R_RANGE, word);
        else if (bk == m_active) reject(R_ACTIVE, word);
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
        if (b >= 2 ** SUM_W) reject(R_RANGE, word);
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
        if (row >= L || (mask >> MASK_W) != 0) reject(R_RANGE, word);
        else begin
          ef.row  = row;
          ef.mask = MASK_W'(mask);
          push(EF_ROW, ef);
          n_accept[opc]++;
        end
      end
      OP_LIN: begin
        k = word[3:0];
        if (k > K_MAX) reject(R_RANGE, word);
        else begin
          ef.k = k;
          push(EF_COMMIT, ef);
          stall_kind = S_COMMIT;
          stall_from = cycle_now + 1;
          n_accept[opc]++;
        end
      end
      OP_VALIDATE: begin
        ef.budget = m_budget;
        ef.active = word[0];
        push(EF_VSTART, ef);
        stall_kind = S_VAL;
        stall_from = cycle_now + 1;
        n_accept[opc]++;
      end
      OP_SWAP: begin
        if (!m_valid[!m_active]) reject(R_NOTVAL, word);
        else begin
          push(EF_SWAP, ef);
          stall_kind = S_SWAP;
          stall_from = cycle_now + 1;
          n_accept[opc]++;
        end
      end
      OP_RUN: begin
        n = word[7:0];
        // PERIODIC before BUSY before NO_TREE (spec, "Code tables").
        if (n == 0 || n >= 2 ** RUN_W) reject(R_RANGE, word);
        else if (periodic_eff) begin
          reject(R_PERIODIC, word);
          n_periodic_err++;
        end else if (busy_eff) reject(R_BUSY, word);
        else if (!m_valid[m_active]) reject(R_NOTREE, word);
        else begin
          ef.count = RUN_W'(n);
          ef.quiet = word[12];
          ef.periodic = word[13];
          ef.stop = word[14];
          ef.budget = m_budget;
          push(EF_RUN, ef);
          m_run_pending = 1'b1;
          if (word[13]) m_arm_pending = 1'b1;
          n_accept[opc]++;
        end
      end
      OP_ABORT: begin
        // An ABORT with no RUN in progress has no effect; whether cmd_rx still strobes the
        // walker then is left open, so the strobe is optional.
        ef.optional = !busy_eff && !periodic_eff;
        push(EF_ABORT, ef);
        n_accept[opc]++;
      end
      OP_STATUS: begin
        rc_pending = 1'b1;
        rc_cur = '{word: word, take: cycle_now, budget: m_budget, bank_item: 1'b0};
        report_taken_pending = 1'b1;
        stall_kind = S_REP;
        stall_from = cycle_now + 1;
        n_accept[opc]++;
      end
      OP_READ: begin
        item = word[23:21];
        node = word[20:16];
        resp = word[15:12];
        x    = word[11:8];
        row  = word[26:24];
        if (((item == IT_NODE || item == IT_BRANCH) && node >= NODES)
            || (item == IT_BRANCH && resp >= NRESP) || (item == IT_WEIGHT && x >= NSYM)
            || ((item == IT_ROW_STAGED || item == IT_ROW_ACTIVE) && row >= L))
          reject(R_RANGE, word);
        else begin
          rc_pending = 1'b1;
          rc_cur = '{
              word: word,
              take: cycle_now,
              budget: m_budget,
              bank_item: read_uses_bank(item)
          };
          report_taken_pending = 1'b1;
          // The read port is needed for the bank items; for the others a request is allowed.
          ef.item = item;
          ef.bnk = bk;
          ef.node = NODE_W'(node);
          ef.resp = Y_W'(resp);
          ef.sym = X_W'(x);
          ef.optional = !read_uses_bank(item);
          push(EF_RDREQ, ef);
          stall_kind = S_REP;
          stall_from = cycle_now + 1;
          n_read[item]++;
          n_accept[opc]++;
        end
      end
      default: begin  // OP_EXT: a page of sub-commands
        if (sub == SUB_CLEAR_FAIL) begin
          push(EF_FCLR, ef);
          n_accept[opc]++;
        end else if (sub == SUB_LIN_TEST) begin
          w8 = word[7:0];
          if (w8 == 0 || (w8 >> L) != 0) reject(R_RANGE, word);
          else if (!m_armed) reject(R_NOTARMED, word);
          else begin
            ef.inj = L'(w8);
            push(EF_INJ, ef);
            n_accept[opc]++;
          end
        end else if (sub == SUB_TRACE_MODE) begin
          ef.mode = word[1:0];
          push(EF_MODE, ef);
          n_accept[opc]++;
        end else if (sub == SUB_IRQ_MASK || sub == SUB_IRQ_CLEAR) begin
          irqbits = word[15:0];
          if ((irqbits >> IRQ_BITS) != 0) reject(R_RANGE, word);
          else begin
            ef.irqbits = IRQ_BITS'(irqbits);
            push((sub == SUB_IRQ_MASK) ? EF_MASK : EF_CLR, ef);
            n_accept[opc]++;
          end
        end else if (sub == SUB_SET_PERIOD) begin
          period = word[23:0];
          if (period < PERIOD_MIN) reject(R_RANGE, word);
          else begin
            ef.period = period;
            push(EF_PERIOD, ef);
            n_accept[opc]++;
          end
        end else if (sub == SUB_READ_EXT) begin
          xitem  = word[23:20];
          tindex = word[4:0];
          if (xitem > XI_LAST || (xitem == 4'd2 && tindex >= NODES)) reject(R_RANGE, word);
          else begin
            rc_pending = 1'b1;
            rc_cur = '{word: word, take: cycle_now, budget: m_budget, bank_item: 1'b0};
            report_taken_pending = 1'b1;
            stall_kind = S_REP;
            stall_from = cycle_now + 1;
            n_xread[xitem]++;
            n_accept[opc]++;
          end
        end else begin
          reject(R_UNKNOWN, word);
        end
      end
    endcase
  endfunction

  function automatic effect_t pop_effect(int kind, string name);
    effect_t ef;
    int lat;
    if (exq[kind].size() == 0) begin
      error($sformatf("unexpected %s strobe", name));
      return '0;
    end
    ef  = exq[kind].pop_front();
    lat = cycle_now - ef.take;
    if (lat < lat_lo(kind) || lat > lat_hi(kind))
      error($sformatf(
            "%s strobe %0d cycles after its command (spec: %0d..%0d)",
            name,
            lat,
            lat_lo(
                kind
            ),
            lat_hi(
                kind
            )
            ));
    return ef;
  endfunction

  function automatic void model_reset();
    for (int i = 0; i < EF_N; i++) exq[i].delete();
    exp_rep.delete();
    m_active = 1'b0;
    m_valid = 2'b00;
    m_budget = BUDGET_RESET;
    m_armed = 1'b0;
    m_be = 1'b0;
    m_run_pending = 1'b0;
    m_arm_pending = 1'b0;
    exp_rep_mask.delete();
    stall_kind = S_NONE;
    reopen_pending = 1'b0;
    swap_active = 1'b0;
    swap_ack_prev = 1'b0;
    commit_active = 1'b0;
    commit_ack_prev = 1'b0;
    rep_hold_prev = 1'b0;
    budget_prev = BUDGET_RESET;
    rc_pending = 1'b0;
    report_taken_pending = 1'b0;
  endfunction

  task automatic check_idle_outputs(string when);
    if (bank_if.wr_valid || lin_if.row_wr || lin_if.commit || lin_if.inj_arm || walk_if.run_start
        || walk_if.run_abort || walk_if.fail_clr || val_if.start || val_if.rd_req
        || bank_if.swap_req || rep_if.valid || trace_if.mode_wr || irq_if.mask_wr || irq_if.clr
        || per_if.period_wr || per_if.arm || per_if.abort || evt_if.error_word
        || evt_if.bank_error || evt_if.validate_done)
      error($sformatf("%s: a strobe, commit, swap_req or rep.valid is high", when));
    if (walk_if.budget !== BUDGET_RESET || val_if.budget !== BUDGET_RESET)
      error($sformatf(
            "%s: budget %0d/%0d, reset value is %0d",
            when,
            walk_if.budget,
            val_if.budget,
            BUDGET_RESET
            ));
  endtask

  // The word of a STATUS, or of a READ item served without the bank read port, from the
  // levels of the cycle after it was taken.
  function automatic logic [31:0] local_report(report_cmd_t rc);
    logic [2:0] item;
    logic [2:0] row;
    if (rc.word[31:28] == OP_STATUS)
      return w_status(
          bank_active,
          bank_valid[0],
          bank_valid[1],
          walk_state,
          walk_rep,
          lin_k != 0,
          lin_alarm,
          walk_fail,
          m_be,
          lin_cnt,
          walk_stray
      );
    if (rc.word[31:28] == OP_EXT) return ext_report(rc.word);
    item = rc.word[23:21];
    row  = rc.word[26:24];
    case (item)
      IT_LIN_K: return w_rlink(lin_inj_bits, lin_inj, lin_k);
      IT_BUDGET: return w_rbudget(rc.budget);
      IT_ROW_STAGED: return w_rrow(1'b0, row, 24'(staged_row(row)));
      default: return w_rrow(1'b1, row, 24'(active_row(row)));
    endcase
  endfunction

  // READ_EXT, from the unit models' values in the cycle after the word was taken: the kept trace
  // only, all zero while none is kept (spec, "Result words").
  function automatic logic [31:0] ext_report(logic [31:0] word);
    int item;
    int index;
    tr_entry_t ent;
    logic valid;
    item  = word[23:20];
    index = word[4:0];
    case (item)
      0:
      return w_ext(
          item,
          tr_kept ? x_hdr(
              tr_mode, 1'b1, tr_frozen, tr_seq, tr_status, tr_index, tr_len
          ) : x_hdr(
              tr_mode, 1'b0, 1'b0, 2'd0, 3'd0, 8'd0, 6'd0)
      );
      1: return w_ext(item, tr_kept ? x_verdict(tr_leaf, tr_seq, tr_sum) : 24'd0);
      2: begin
        valid = tr_kept && index < int'(tr_len);
        ent   = tr_entries[index];
        return w_ext(
            item,
            tr_kept ? x_entry(
                tr_seq,
                valid,
                valid ? ent.node : 0,
                index,
                valid ? ent.has_y : 0,
                valid ? ent.y : 0,
                valid ? ent.x : 0
            ) : x_entry(
                2'd0, 1'b0, 0, index, 0, 0, 0)
        );
      end
      3: return w_ext(item, x_irq(irq_out, irq_mask, irq_status));
      4: return w_ext(item, per_period);
      5: return w_ext(item, per_done);
      6: return w_ext(item, per_failed);
      7: return w_ext(item, per_over);
      default:
      return w_ext(
          item,
          x_state2(
              per_active,
              per_pending,
              per_stop,
              tr_mode,
              tr_kept,
              tr_frozen,
              tr_recording,
              per_count)
      );
    endcase
  endfunction

  // The bits of a READ_EXT word the specification fixes: all of them. A TRACE_ENTRY shows its
  // entry's node, symbol and response only while valid (0 otherwise); with no trace kept a
  // TRACE_HDR shows only the mode in force and a TRACE_ENTRY only the index asked for.
  function automatic logic [31:0] ext_mask(logic [31:0] word);
    logic [31:0] mask;
    mask = '1;
    return mask;
  endfunction

  // The word of a READ of a bank item, from the read port's answer.
  function automatic logic [31:0] bank_report(report_cmd_t rc);
    logic bk;
    int   node;
    int   resp;
    int   x;
    bk   = rc.word[27];
    node = rc.word[20:16];
    resp = rc.word[15:12];
    x    = rc.word[11:8];
    case (rc.word[23:21])
      IT_NODE:   return w_rnode(bk, rd_hdr_perr, node, rd_used, rd_sync, rd_node_sym);
      IT_BRANCH: return w_rbranch(bk, rd_br_perr, node, resp, rd_kind, rd_value);
      IT_WEIGHT: return w_rweight(bk, rd_weight_perr, x, rd_weight);
      default:   return w_ryalpha(bk, rd_yalpha_perr, rd_yalpha);
    endcase
  endfunction

  always @(posedge clk) begin : monitor
    int max_seq;
    int min_seq;
    effect_t ef;
    logic [31:0] word;
    bit be_set;
    max_seq = -1;
    if (!rst_n) begin
      if (!rst_prev) check_idle_outputs("in reset");
      model_reset();
    end else begin
      if (!rst_prev) begin
        check_idle_outputs("first cycle after reset");
        void'(check(cmd_ready === 1'b1, "cmd_ready not high after reset"));
      end
      void'(check_known(
          {
            cmd_ready,
            rep_if.valid,
            bank_if.wr_valid,
            walk_if.run_start,
            walk_if.run_abort,
            walk_if.fail_clr,
            bank_if.swap_req,
            lin_if.commit,
            lin_if.row_wr,
            lin_if.inj_arm,
            val_if.start,
            val_if.rd_req,
            trace_if.mode_wr,
            irq_if.mask_wr,
            irq_if.clr,
            per_if.period_wr,
            per_if.arm,
            per_if.abort,
            evt_if.error_word,
            evt_if.bank_error,
            evt_if.validate_done
          },
          "control output"
      ));

      // cmd_ready: low through a stall, back within the bound, high otherwise (spec,
      // "Command flow").
      if (stall_kind != S_NONE && cycle_now >= stall_from) begin
        if (cmd_ready) error("cmd_ready high while a command is in progress");
      end else if (reopen_pending) begin
        if (cmd_ready) begin
          reopen_pending = 1'b0;
          if (cycle_now - release_cycle > max_reopen) max_reopen = cycle_now - release_cycle;
        end else if (cycle_now >= reopen_by) begin
          error(
              $sformatf(
              "cmd_ready still low %0d cycles after the command finished", cycle_now - release_cycle
              ));
          reopen_pending = 1'b0;
        end
      end else if (!cmd_ready) begin
        error("cmd_ready low with no command in progress");
      end

      // The word of a STATUS or of a READ not served by the read port, from this cycle's
      // levels: the cycle after the command was taken.
      if (rc_pending && !rc_cur.bank_item && cycle_now == rc_cur.take + 1) begin
        expect_rep(local_report(rc_cur), (rc_cur.word[31:28] == OP_EXT) ? ext_mask(rc_cur.word
                   ) : '1);
        rc_pending = 1'b0;
      end

      if (cmd_valid && cmd_ready) take_command(cmd_data);

      // Strobes and levels against the queued effects.
      if (bank_if.wr_valid) begin
        ef = pop_effect(EF_WR, "wr_valid");
        if (max_seq < ef.seq) max_seq = ef.seq;
        if (bank_if.wr_op !== ef.op || bank_if.wr_bank !== ef.bnk)
          error($sformatf(
                "write op/bank %0d/%0d, expected %0d/%0d",
                bank_if.wr_op,
                bank_if.wr_bank,
                ef.op,
                ef.bnk
                ));
        case (ef.op)
          WROP_WEIGHT:
          if (bank_if.wr_sym !== ef.sym || bank_if.wr_weight !== ef.weight)
            error($sformatf(
                  "SET_WEIGHT x/w %0d/%0d, expected %0d/%0d",
                  bank_if.wr_sym,
                  bank_if.wr_weight,
                  ef.sym,
                  ef.weight
                  ));
          WROP_YALPHA: void'(check_eq(bank_if.wr_yalpha, ef.yalpha, "SET_YALPHA set"));
          WROP_NODE:
          if (bank_if.wr_node !== ef.node || bank_if.wr_sym !== ef.sym ||
              bank_if.wr_sync !== ef.sync)
            error($sformatf(
                  "WR_NODE node/x/sync %0d/%0d/%0d, expected %0d/%0d/%0d",
                  bank_if.wr_node,
                  bank_if.wr_sym,
                  bank_if.wr_sync,
                  ef.node,
                  ef.sym,
                  ef.sync
                  ));
          WROP_BRANCH:
          if (bank_if.wr_node !== ef.node || bank_if.wr_resp !== ef.resp ||
              bank_if.wr_kind !== ef.kind || (ef.kind != K_NONE && bank_if.wr_value !== ef.value))
            error($sformatf(
                  "WR_BRANCH node/y/kind/value %0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d",
                  bank_if.wr_node,
                  bank_if.wr_resp,
                  bank_if.wr_kind,
                  bank_if.wr_value,
                  ef.node,
                  ef.resp,
                  ef.kind,
                  ef.value
                  ));
          default: ;
        endcase
      end
      if (lin_if.row_wr) begin
        ef = pop_effect(EF_ROW, "row_wr");
        if (max_seq < ef.seq) max_seq = ef.seq;
        if (lin_if.row_idx !== ef.row || lin_if.row_mask !== ef.mask)
          error($sformatf(
                "SET_LIN_ROW row/mask %0d/%h, expected %0d/%h",
                lin_if.row_idx,
                lin_if.row_mask,
                ef.row,
                ef.mask
                ));
      end
      if (per_if.arm && !walk_if.run_start) error("period_tmr's arm without run_start");
      if (walk_if.run_abort !== per_if.abort)
        error("ABORT's run_abort and period_tmr's abort not in the same cycle");
      if (walk_if.run_start) begin
        ef = pop_effect(EF_RUN, "run_start");
        if (max_seq < ef.seq) max_seq = ef.seq;
        // A periodic RUN drives run_start with run_periodic and arm together (spec, "Command
        // flow"); it is quiet whatever bit 12 says, so run_quiet is compared for plain RUNs.
        if (walk_if.run_periodic !== ef.periodic || per_if.arm !== ef.periodic)
          error($sformatf(
                "run_start with run_periodic %0d and arm %0d, expected %0d",
                walk_if.run_periodic,
                per_if.arm,
                ef.periodic
                ));
        if (ef.periodic && (per_if.arm_count !== ef.count || per_if.arm_stop !== ef.stop))
          error($sformatf(
                "arm count/stop %0d/%0d, expected %0d/%0d",
                per_if.arm_count,
                per_if.arm_stop,
                ef.count,
                ef.stop
                ));
        if (walk_if.run_count !== ef.count || walk_if.budget !== ef.budget ||
            (!ef.periodic && walk_if.run_quiet !== ef.quiet))
          error($sformatf(
                "run_start count/budget/quiet %0d/%0d/%0d, expected %0d/%0d/%0d",
                walk_if.run_count,
                walk_if.budget,
                walk_if.run_quiet,
                ef.count,
                ef.budget,
                ef.quiet
                ));
      end
      if (walk_if.run_abort) begin
        ef = pop_effect(EF_ABORT, "abort");
        if (!ef.optional && max_seq < ef.seq) max_seq = ef.seq;
      end
      if (walk_if.fail_clr) begin
        ef = pop_effect(EF_FCLR, "fail_clr");
        if (max_seq < ef.seq) max_seq = ef.seq;
      end
      if (trace_if.mode_wr) begin
        ef = pop_effect(EF_MODE, "mode_wr");
        if (max_seq < ef.seq) max_seq = ef.seq;
        void'(check_eq(trace_if.mode, ef.mode, "TRACE_MODE mode"));
      end
      if (irq_if.mask_wr) begin
        ef = pop_effect(EF_MASK, "mask_wr");
        if (max_seq < ef.seq) max_seq = ef.seq;
        void'(check_eq(irq_if.mask, ef.irqbits, "IRQ_MASK mask"));
      end
      if (irq_if.clr) begin
        ef = pop_effect(EF_CLR, "irq clr");
        if (max_seq < ef.seq) max_seq = ef.seq;
        void'(check_eq(irq_if.clr_bits, ef.irqbits, "IRQ_CLEAR bits"));
      end
      if (per_if.period_wr) begin
        ef = pop_effect(EF_PERIOD, "period_wr");
        if (max_seq < ef.seq) max_seq = ef.seq;
        void'(check_eq(per_if.period, ef.period, "SET_PERIOD period"));
      end
      if (lin_if.inj_arm) begin
        ef = pop_effect(EF_INJ, "inj_arm");
        if (max_seq < ef.seq) max_seq = ef.seq;
        void'(check_eq(lin_if.inj_bits, ef.inj, "LIN_TEST inj_bits"));
      end
      if (val_if.start) begin
        ef = pop_effect(EF_VSTART, "val.start");
        if (max_seq < ef.seq) max_seq = ef.seq;
        void'(check_eq(val_if.budget, ef.budget, "val.budget at start"));
        void'(check_eq(val_if.start_active, ef.active, "val.start_active"));
      end
      if (val_if.rd_req) begin
        ef = pop_effect(EF_RDREQ, "rd_req");
        if (!ef.optional) begin
          if (max_seq < ef.seq) max_seq = ef.seq;
          // Only the fields the item uses are compared.
          void'(check_eq(val_if.rd_bank, ef.bnk, "READ rd_bank"));
          if (ef.item == IT_NODE || ef.item == IT_BRANCH)
            void'(check_eq(val_if.rd_node, ef.node, "READ rd_node"));
          if (ef.item == IT_BRANCH) void'(check_eq(val_if.rd_resp, ef.resp, "READ rd_resp"));
          if (ef.item == IT_WEIGHT) void'(check_eq(val_if.rd_sym, ef.sym, "READ rd_sym"));
        end
      end
      if (rd_ack && rc_pending && rc_cur.bank_item) begin
        expect_rep(bank_report(rc_cur));
        rc_pending = 1'b0;
      end
      if (walk_if.budget !== val_if.budget)
        error($sformatf("walk.budget %0d and val.budget %0d differ", walk_if.budget, val_if.budget
              ));
      if (walk_if.budget !== budget_prev) begin
        ef = pop_effect(EF_BUDGET, "budget change");
        if (max_seq < ef.seq) max_seq = ef.seq;
        void'(check_eq(walk_if.budget, ef.budget, "budget"));
      end
      budget_prev = walk_if.budget;
      if (walk_if.busy) m_run_pending = 1'b0;
      if (per_if.active) m_arm_pending = 1'b0;

      // Commit request: raised once per accepted SET_LIN, held with its k until commit_ack,
      // dropped in the next cycle; cmd_ready returns in the cycle after the acknowledge.
      if (commit_ack_prev && lin_if.commit)
        error("commit still high in the cycle after commit_ack");
      commit_ack_prev = 1'b0;
      if (lin_if.commit) begin
        if (!commit_active) begin
          ef = pop_effect(EF_COMMIT, "commit");
          if (max_seq < ef.seq) max_seq = ef.seq;
          commit_active = 1'b1;
          commit_k_held = ef.k;
        end
        void'(check_eq(lin_if.commit_k, commit_k_held, "commit_k while commit is held"));
        if (lin_if.commit_ack) begin
          commit_active = 1'b0;
          commit_ack_prev = 1'b1;
          m_armed = (commit_k_held != 0);
          if (cycle_now - stall_from > commit_wait_max) commit_wait_max = cycle_now - stall_from;
          if (stall_kind == S_COMMIT) begin
            stall_kind = S_NONE;
            reopen_pending = 1'b1;
            release_cycle = cycle_now;
            reopen_by = cycle_now + 1;
          end else begin
            error("commit_ack with no SET_LIN in progress");
          end
        end
      end else if (commit_active) begin
        error("commit fell without commit_ack");
        commit_active = 1'b0;
      end

      // Swap request: raised once per accepted SWAP, held until swap_ack, then dropped.
      if (swap_ack_prev && bank_if.swap_req)
        error("swap_req still high in the cycle after swap_ack");
      if (bank_if.swap_req && !swap_req_prev) begin
        ef = pop_effect(EF_SWAP, "swap_req");
        if (max_seq < ef.seq) max_seq = ef.seq;
        swap_active = 1'b1;
      end
      if (swap_active && !bank_if.swap_req) error("swap_req fell without swap_ack");
      swap_ack_prev = bank_if.swap_req && bank_if.swap_ack;
      if (swap_ack_prev) begin
        m_active = !m_active;
        swap_active = 1'b0;
        if (stall_kind == S_SWAP) begin
          stall_kind = S_NONE;
          reopen_pending = 1'b1;
          release_cycle = cycle_now;
          reopen_by = cycle_now + 1;  // spec SWAP timing diagram: cmd_ready high after swap_ack
        end
      end
      swap_req_prev = bank_if.swap_req;

      // The sticky bank-error bit: set by a walker bank error or a PARITY or TABLE_PARITY fail,
      // cleared by CLEAR_FAIL; a set at the clear's edge wins.
      be_set = walk_if.bank_err_evt || (val_if.done && !val_if.pass &&
                                        (val_if.reason == VF_PARITY ||
                                         val_if.reason == VF_TABLE_PARITY));
      if (walk_if.fail_clr) m_be = 1'b0;
      if (be_set) m_be = 1'b1;
      // The interrupt events cmd_rx owns (spec, "irq_ctl"): BANK_ERROR at the edge BE is set,
      // VALIDATE_DONE with the validator's done, ERROR in the first cycle its error word is
      // offered to res_tx (one cycle after the rejected word is taken).
      void'(check_eq(evt_if.bank_error, be_set, "irq BANK_ERROR event"));
      void'(check_eq(evt_if.validate_done, val_if.done, "irq VALIDATE_DONE event"));
      // The ERROR event's cycle is compared strictly in irq_events; the other tests compare
      // counts, one event per error word, at most one apart at any time.
      if (!rst_prev) begin
        err_balance = 0;
      end
      new_err_word = rep_if.valid && !rep_hold_prev && rep_if.data[31:28] == 4'h4;
      if (strict_error_evt)
        void'(check_eq(
            evt_if.error_word,
            new_err_word,
            "irq ERROR event in the first cycle its error word is valid"
        ));
      err_balance = err_balance + int'(evt_if.error_word) - int'(new_err_word);
      if (err_balance > 1 || err_balance < -1)
        error($sformatf("ERROR events and error words apart by %0d", err_balance));
      if (evt_if.error_word) n_error_evt++;
      if (walk_if.bank_err_evt) m_valid[m_active] = 1'b0;

      // Validator answer: the report follows, and the checked bank's flag takes the result.
      if (val_if.done) begin
        if (stall_kind != S_VAL) error("validator done with no VALIDATE");
        expect_rep(
            w_val(
            val_if.pass, val_if.bank, val_if.recheck, val_if.reason, val_if.node, val_if.weight));
        if (!val_if.pass) m_valid[val_if.bank] = 1'b0;
        else if (val_if.bank != m_active) m_valid[val_if.bank] = 1'b1;
      end

      // Report stream: valid/ready rule, exact words, in order.
      if (rep_hold_prev && (!rep_if.valid || rep_if.data !== rep_data_prev))
        error("rep word withdrawn or changed under back-pressure");
      if (rep_if.valid) begin
        if (exp_rep.size() == 0) begin
          error($sformatf("unexpected report word %h", rep_if.data));
        end else begin
          exp_rep_seen = 1'b1;
          if (rep_if.ready) begin
            logic [31:0] mask;
            word = exp_rep.pop_front();
            mask = exp_rep_mask.pop_front();
            rep_log.push_back(rep_if.data);
            void'(check_eq(rep_if.data & mask, word & mask, "report word"));
            if (stall_kind == S_REP || stall_kind == S_VAL) begin
              stall_kind = S_NONE;
              reopen_pending = 1'b1;
              release_cycle = cycle_now;
              reopen_by = cycle_now + REOPEN_LAT;
            end
            report_taken_pending = 1'b0;
          end
        end
      end
      rep_hold_prev = rep_if.valid && !rep_if.ready;
      rep_data_prev = rep_if.data;
      if (exp_rep.size() > 0 && !exp_rep_seen && cycle_now > exp_rep_due) begin
        error($sformatf("report word %h not offered in time", exp_rep[0]));
        exp_rep_seen = 1'b1;
      end

      // Deadlines, and no command's effect before an earlier command's effect.
      min_seq = 32'h7fffffff;
      for (int i = 0; i < EF_N; i++) begin
        while (exq[i].size() > 0 && exq[i][0].optional && cycle_now >= exq[i][0].take + lat_hi(
            i
        ))
        void'(exq[i].pop_front());
        if (exq[i].size() > 0) begin
          if (cycle_now >= exq[i][0].take + lat_hi(i)) begin
            error($sformatf(
                  "missing effect (kind %0d) of the command taken in cycle %0d", i, exq[i][0].take
                  ));
            void'(exq[i].pop_front());
          end else if (!exq[i][0].optional && exq[i][0].seq < min_seq) begin
            min_seq = exq[i][0].seq;
          end
        end
      end
      if (max_seq >= 0 && min_seq < max_seq)
        error($sformatf("effects out of command order (%0d before %0d)", max_seq, min_seq));
    end
    rst_prev = rst_n;
    report_out <= report_taken_pending;
    begin
      bit quiet;
      quiet = (stall_kind == S_NONE) && !reopen_pending && exp_rep.size() == 0 && !swap_active
          && !commit_active && !rc_pending;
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
  function automatic logic [31:0] c_validate(bit active);
    return {OP_VALIDATE, 27'd0, active};
  endfunction
  function automatic logic [31:0] c_run(int n, bit quiet = 1'b0, bit periodic = 1'b0,
                                        bit stop = 1'b0);
    return {OP_RUN, 13'd0, stop, periodic, quiet, 4'd0, 8'(n)};
  endfunction
  function automatic logic [31:0] c_read(logic bk, logic [2:0] item, int row = 0, int node = 0,
                                         int y = 0, int x = 0);
    return {OP_READ, bk, 3'(row), item, 5'(node), 4'(y), 4'(x), 8'd0};
  endfunction
  function automatic logic [31:0] c_ext(int sub, int low = 0);
    return {OP_EXT, 4'(sub), 24'(low)};
  endfunction
  function automatic logic [31:0] c_clear_fail();
    return c_ext(SUB_CLEAR_FAIL);
  endfunction
  function automatic logic [31:0] c_lin_test(int bits);
    return c_ext(SUB_LIN_TEST, bits);
  endfunction
  function automatic logic [31:0] c_trace_mode(int mode);
    return c_ext(SUB_TRACE_MODE, mode);
  endfunction
  function automatic logic [31:0] c_irq_mask(int mask);
    return c_ext(SUB_IRQ_MASK, mask);
  endfunction
  function automatic logic [31:0] c_irq_clear(int bits);
    return c_ext(SUB_IRQ_CLEAR, bits);
  endfunction
  function automatic logic [31:0] c_period(int period);
    return c_ext(SUB_SET_PERIOD, period);
  endfunction
  function automatic logic [31:0] c_read_ext(int item, int index = 0);
    return c_ext(SUB_READ_EXT, (item << 20) | index);
  endfunction

  // Bits a command uses; the others are reserved and must be ignored.
  function automatic logic [31:0] used_bits(logic [31:0] word);
    case (word[31:28])
      OP_CLEAR: return 32'hF800_0000;
      OP_WEIGHT: return 32'hF800_0FFF;
      OP_YALPHA: return 32'hF800_FFFF;
      OP_NODE: return 32'hF81F_1F00;
      OP_BRANCH: return 32'hF81F_F3FF;
      OP_BUDGET: return 32'hF000_FFFF;
      OP_ROW: return 32'hF7FF_FFFF;
      OP_LIN: return 32'hF000_000F;
      OP_VALIDATE: return 32'hF000_0001;
      OP_RUN: return word[13] ? 32'hF000_70FF : 32'hF000_30FF;
      OP_READ: return 32'hFFFF_FF00;
      OP_EXT:
      case (word[27:24])
        SUB_LIN_TEST: return 32'hFF00_00FF;
        SUB_TRACE_MODE: return 32'hFF00_0003;
        SUB_IRQ_MASK, SUB_IRQ_CLEAR: return 32'hFF00_FFFF;
        SUB_SET_PERIOD: return 32'hFFFF_FFFF;
        SUB_READ_EXT: return 32'hFFF0_001F;
        default: return 32'hFF00_0000;
      endcase
      default: return 32'hF000_0000;
    endcase
  endfunction

  function automatic logic [31:0] with_reserved(logic [31:0] word);
    logic [31:0] used;
    used = used_bits(word);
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
    if (pick < 9) opc = OP_WEIGHT;
    else if (pick < 14) opc = OP_YALPHA;
    else if (pick < 23) opc = OP_NODE;
    else if (pick < 35) opc = OP_BRANCH;
    else if (pick < 38) opc = OP_CLEAR;
    else if (pick < 42) opc = OP_BUDGET;
    else if (pick < 47) opc = OP_ROW;
    else if (pick < 51) opc = OP_LIN;
    else if (pick < 58) opc = OP_VALIDATE;
    else if (pick < 63) opc = OP_SWAP;
    else if (pick < 70) opc = OP_RUN;
    else if (pick < 74) opc = OP_ABORT;
    else if (pick < 78) opc = OP_STATUS;
    else if (pick < 81) opc = OP_NOP;
    else if (pick < 91) opc = OP_READ;
    else opc = OP_EXT;
    word = $urandom();
    case (opc)
      OP_WEIGHT:
      if (legal) word = c_weight(bk, rnd(0, NSYM - 1), rnd(0, 2 ** W_W - 1));
      else word = c_weight(bk, rnd(0, 15), rnd(0, 255));
      OP_YALPHA:
      if (legal) word = c_yalpha(bk, rnd(0, 2 ** NRESP - 1));
      else word = c_yalpha(bk, rnd(0, 65535));
      OP_NODE: word = c_node(bk, rnd(0, 31), 1'(rnd(0, 1)), legal ? rnd(0, NSYM - 1) : rnd(0, 15));
      OP_BRANCH: begin
        int kind;
        int value;
        kind = legal ? rnd(0, 2) : rnd(0, 3);
        value = (legal && kind != 0) ? rnd(0, (kind == 1) ? NODES - 1 : 2 ** LABEL_W - 1) :
            rnd(0, 255);
        word = c_branch(bk, rnd(0, 31), legal ? rnd(0, NRESP - 1) : rnd(0, 15), kind, value);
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
      OP_VALIDATE: word = c_validate(1'(rnd(0, 1)));
      OP_RUN:
      word = c_run(legal ? rnd(1, 2 ** RUN_W - 1) : rnd(0, 255), 1'(rnd(0, 1)), rnd(0, 3) == 0,
                   1'(rnd(0, 1)));
      OP_READ:
      word = c_read(
          1'(rnd(
              0, 1
          )),
          3'(rnd(
              0, 7
          )),
          legal ? rnd(
              0, L - 1
          ) : rnd(
              0, 7
          ),
          rnd(
              0, 31
          ),
          legal ? rnd(
              0, NRESP - 1
          ) : rnd(
              0, 15
          ),
          legal ? rnd(
              0, NSYM - 1
          ) : rnd(
              0, 15)
      );
      OP_EXT: begin
        int sub;
        sub = (rnd(0, 99) < 85) ? rnd(0, 6) : rnd(SUB_FIRST_UNKNOWN, 15);
        case (sub)
          SUB_TRACE_MODE: word = c_trace_mode(rnd(0, 3));
          SUB_IRQ_MASK, SUB_IRQ_CLEAR:
          word = c_ext(sub, legal ? rnd(0, 2 ** IRQ_BITS - 1) : rnd(0, 65535));
          SUB_SET_PERIOD:
          word = c_period(
              legal ? rnd(PERIOD_MIN, 5000) : ((rnd(0, 1) == 1) ? rnd(0, 70) : $urandom()));
          SUB_READ_EXT: word = c_read_ext(legal ? rnd(0, XI_LAST) : rnd(0, 15), rnd(0, 31));
          default: word = c_ext(sub, legal ? rnd(1, 2 ** L - 1) : rnd(0, 255));
        endcase
      end
      default: word = c_op(opc);
    endcase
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
    if (rep_log.size() == 0) begin
      error($sformatf("%s: no report word, expected %h", what, word));
      return;
    end
    got = rep_log.pop_front();
    void'(check_eq(got, word, what));
  endtask

  task automatic expect_log_empty(string what);
    if (!check(rep_log.size() == 0, $sformatf("%s: unexpected report word", what)))
      $display("  first unexpected word %h", rep_log[0]);
    rep_log.delete();
  endtask

  task automatic apply_reset(int cycles);
    cmd_q.delete();
    val_res_q.delete();
    $display("[%0d] reset for %0d cycles", cycle_now + 1, cycles);
    $fflush();
    cr.reset(cycles);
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
    logic shadow;
    shadow = !m_active;
    push_val(1'b1, 0, 0, 3);
    send(c_validate(1'b0));
    send(c_op(OP_SWAP));
    wait_quiet();
    expect_log(w_val(1'b1, shadow, 1'b0, 4'd0, 0, 3), "VALIDATE pass");
  endtask

  // Manual drive: one word offered from the next cycle until taken; returns at the edge that
  // ends the cycle it was taken in.
  task automatic send_now(logic [31:0] word, output int taken_cycle);
    manual = 1'b1;
    cmd_valid <= 1'b1;
    cmd_data  <= word;
    @(posedge clk);
    while (!cmd_ready) @(posedge clk);
    taken_cycle = cycle_now;
    cmd_valid <= 1'b0;
    cmd_data  <= $urandom();
    manual = 1'b0;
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
    expect_log(32'h86000003, "customer example VALIDATE (spec: 86000003)");
    expect_log_empty("customer example");
  endtask

  // ---------------------------------------------------------------- tests
  typedef struct {
    logic [31:0] cmd;
    logic [31:0] want;
    string what;
  } case_t;

  // Sends each command alone and compares its one word with the expected one.
  task automatic run_cases(case_t cases[$]);
    foreach (cases[i]) begin
      send(cases[i].cmd);
      wait_drained();
      expect_log(cases[i].want, cases[i].what);
      expect_log_empty(cases[i].what);
    end
  endtask

  task automatic t_reset_state();
    repeat (20) @(posedge clk);
    send(c_op(OP_STATUS));
    wait_quiet();
    expect_log(32'hC000_0000, "STATUS after reset");
    expect_log_empty("reset_state");
  endtask

  task automatic t_throughput();
    // The commands that leave cmd_ready high (spec, "Command flow") run at one word per cycle:
    // the monitor fails on any cycle cmd_ready is low without a command in progress.
    int start;
    int took;
    // Every field stays within the parameters' ranges, so no word is refused.
    send(c_lin((K_MAX < 2) ? K_MAX : 2));  // LIN_TEST needs an armed lin_chk
    wait_quiet();
    gap_pct = 0;
    for (int i = 0; i < 200; i++) begin
      case (i % 9)
        0: send(with_reserved(c_op(OP_NOP)));
        1: send(with_reserved(c_weight(1, i % NSYM, i % (2 ** W_W))));
        2: send(with_reserved(c_budget(i % (2 ** SUM_W))));
        3: send(with_reserved(c_row(i % L, (i * 77) % (2 ** MASK_W))));
        4: send(with_reserved(c_clear_fail()));
        5: send(with_reserved(c_lin_test(1 + i % (2 ** L - 1))));
        6: send(with_reserved(c_yalpha(1, i % (2 ** NRESP))));
        7: send(with_reserved(c_node(1, i % NODES, i % 2, i % NSYM)));
        default: send(with_reserved(c_op(OP_ABORT)));
      endcase
    end
    @(posedge clk);
    start = cycle_now;
    wait_drained();
    took = cycle_now - start - 4;
    $display("throughput: 200 words in %0d cycles", took);
    void'(check(took <= 210, "non-reporting commands not at one word per cycle"));
    expect_log_empty("throughput");
    // SET_LIN with no report held: taken in e, commit acknowledged in e+1, cmd_ready high in
    // e+2, so a stream of SET_LIN takes two cycles per word.
    for (int i = 0; i < 40; i++) send(c_lin(i % (K_MAX + 1)));
    @(posedge clk);
    start = cycle_now;
    wait_drained();
    took = cycle_now - start - 4;
    $display("throughput: 40 SET_LIN in %0d cycles (2 per word)", took);
    void'(check(took <= 84, "SET_LIN stream not at two cycles per word"));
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
    // Opcode 0xF with sub-opcodes 7..15 (2..15 in 1.0; 2 to 6 are defined since 2.0): UNKNOWN_OP
    // naming the opcode and the sub-opcode.
    rep_ready_pct = 50;
    for (int round = 0; round < 2; round++) begin
      for (int sub = SUB_FIRST_UNKNOWN; sub < 16; sub++) begin
        logic [31:0] word;
        word = (round == 0) ? c_ext(sub) : {OP_EXT, 4'(sub), 24'($urandom())};
        send(word);
        send(c_op(OP_NOP));
      end
      wait_quiet();
      for (int sub = SUB_FIRST_UNKNOWN; sub < 16; sub++)
      expect_log(w_err(R_UNKNOWN, OP_EXT, 4'(sub)), $sformatf("UNKNOWN_OP 0xF sub %0d", sub));
      expect_log_empty("unknown_op");
    end
  endtask

  task automatic range_case(logic [31:0] word, string what);
    send(word);
    wait_quiet();
    expect_log(w_err(R_RANGE, word[31:28], (word[31:28] == OP_EXT) ? word[27:24] : 4'd0), what);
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
    range_case(c_run(0, 1'b1), "quiet RUN 0: RANGE");
    // READ: only the fields the item uses are checked.
    for (int y = 4; y < 16; y++)
      range_case(c_read(1, IT_BRANCH, 0, 3, y, 0), $sformatf("READ BRANCH y=%0d", y));
    for (int x = 4; x < 16; x++)
      range_case(c_read(0, IT_WEIGHT, 0, 0, 0, x), $sformatf("READ WEIGHT x=%0d", x));
    for (int row = 2; row < 8; row++) begin
      range_case(c_read(0, IT_ROW_STAGED, row), $sformatf("READ ROW_STAGED row %0d", row));
      range_case(c_read(1, IT_ROW_ACTIVE, row), $sformatf("READ ROW_ACTIVE row %0d", row));
    end
    // LIN_TEST: bits = 0 or a bit at or above L (lin_chk armed, so RANGE is the only check).
    accept_case(c_lin(1), "SET_LIN 1");
    range_case(c_lin_test(0), "LIN_TEST bits 0");
    for (int bit_idx = L; bit_idx < 8; bit_idx++)
      range_case(c_lin_test((1 << bit_idx) | 1), $sformatf("LIN_TEST bit %0d", bit_idx));
    accept_case(c_lin_test(2 ** L - 1), "LIN_TEST all L bits");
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
      expect_log(w_err(R_ACTIVE, ops[i], 4'd0), $sformatf("ACTIVE_BANK op %0h", ops[i]));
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
      expect_log(w_err(R_ACTIVE, ops[i], 4'd0), $sformatf("ACTIVE_BANK B op %0h", ops[i]));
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
    send(c_validate(1'b0));
    send(c_op(OP_SWAP));
    wait_quiet();
    expect_log(w_val(1'b0, 1'b1, 1'b0, 4'd1, 7, 0), "VALIDATE BAD_SYMBOL");
    expect_log(32'h44A0_0000, "SWAP after a failed VALIDATE");
    // A write right before SWAP clears the flag the SWAP checks.
    push_val(1'b1, 0, 0, 9);
    send(c_validate(1'b0));
    send(c_node(1, 4, 0, 1));
    send(c_op(OP_SWAP));
    wait_quiet();
    expect_log(w_val(1'b1, 1'b1, 1'b0, 4'd0, 0, 9), "VALIDATE pass");
    expect_log(32'h44A0_0000, "SWAP in the cycle after a write");
    push_val(1'b1, 0, 0, 9);
    send(c_validate(1'b0));
    send(c_clear(1));
    repeat (6) send(c_op(OP_NOP));
    send(c_op(OP_SWAP));
    wait_quiet();
    expect_log(w_val(1'b1, 1'b1, 1'b0, 4'd0, 0, 9), "VALIDATE pass");
    expect_log(32'h44A0_0000, "SWAP after CLEAR");
    // A rejected write to the active bank leaves the shadow flag alone.
    push_val(1'b1, 0, 0, 9);
    send(c_validate(1'b0));
    send(c_weight(0, 1, 1));
    send(c_op(OP_SWAP));
    wait_quiet();
    expect_log(w_val(1'b1, 1'b1, 1'b0, 4'd0, 0, 9), "VALIDATE pass");
    expect_log(32'h4320_0000, "SET_WEIGHT to the active bank");
    expect_log_empty("SWAP after a rejected write is accepted");
  endtask

  task automatic t_validate();
    val_result_t results[8];
    results[0] = '{1'b1, 4'd0, 5'd0, 9'd3};
    results[1] = '{1'b0, 4'd1, 5'd31, 9'd0};
    results[2] = '{1'b0, 4'd2, 5'd17, 9'd0};
    results[3] = '{1'b0, 4'd3, 5'd0, 9'd0};
    results[4] = '{1'b0, 4'd4, 5'd0, 9'd300};
    results[5] = '{1'b1, 4'd0, 5'd0, 9'd511};
    results[6] = '{1'b0, 4'd5, 5'd29, 9'd0};
    results[7] = '{1'b0, 4'd6, 5'd0, 9'd0};
    rep_ready_pct = 40;
    for (int round = 0; round < 3; round++) begin
      val_min = (round == 0) ? 0 : 1;
      val_max = (round == 0) ? 0 : NODES + 1;
      foreach (results[i]) begin
        val_res_q.push_back(results[i]);
        send(c_validate(1'b0));
        send(c_op(OP_STATUS));  // waits behind the VALIDATE
      end
      wait_quiet();
      foreach (results[i]) begin
        expect_log(
            w_val(results[i].pass, 1'b1, 1'b0, results[i].reason, results[i].node, results[i].weight
            ), $sformatf("VALIDATE result %0d", i));
        if (!check(
                rep_log.size() > 0 && rep_log[0][31:30] == 2'b11,
                "STATUS did not follow its VALIDATE report"
            ))
          return;
        void'(rep_log.pop_front());
      end
    end
    expect_log_empty("validate");
    // Budget in force goes with the start.
    send(c_budget(40));
    val_res_q.push_back('{1'b0, 4'd4, 5'd0, 9'd41});
    send(c_validate(1'b0));
    wait_quiet();
    expect_log(w_val(1'b0, 1'b1, 1'b0, 4'd4, 0, 41), "VALIDATE OVER_BUDGET 41 at budget 40");
  endtask

  task automatic t_swap();
    push_val(1'b1, 0, 0, 3);
    send(c_validate(1'b0));
    wait_quiet();
    expect_log(w_val(1'b1, 1'b1, 1'b0, 4'd0, 0, 3), "VALIDATE pass");
    // The walker is not at the root for a while: swap_req waits, later commands wait.
    swap_hold = 1'b1;
    send(c_op(OP_SWAP));
    send(c_weight(0, 1, 1));  // bank A is still active until the swap
    send(c_op(OP_STATUS));
    repeat (40) @(posedge clk);
    void'(check(cmd_q.size() == 2, "commands after a pending SWAP were taken"));
    void'(check(bank_if.swap_req, "swap_req not held while the walker is busy"));
    swap_hold = 1'b0;
    wait_quiet();
    expect_log(32'hE800_0000, "STATUS after SWAP: B active, B validated, A cleared");
    // Second SWAP without validating A: rejected; then validate A and roll back and forth.
    send(c_op(OP_SWAP));
    wait_quiet();
    expect_log(32'h44A0_0000, "SWAP of the unvalidated bank A");
    push_val(1'b1, 0, 0, 5);
    send(c_validate(1'b0));
    send(c_op(OP_SWAP));
    send(c_op(OP_STATUS));
    send(c_op(OP_SWAP));
    send(c_op(OP_STATUS));
    send(c_op(OP_SWAP));
    send(c_op(OP_STATUS));
    wait_quiet();
    expect_log(w_val(1'b1, 1'b0, 1'b0, 4'd0, 0, 5), "VALIDATE A");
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
    int taken;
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
      send_now(c_run(1), taken);
      // Taken in cycle c: run_start in c+1, busy in c+2 .. c+1+run_len.
      repeat (run_len + variant) @(posedge clk);
      manual = 1'b1;
      cmd_valid <= 1'b1;
      cmd_data  <= c_run(4);
      @(posedge clk);
      void'(check(cmd_ready, "cmd_ready low at the second RUN"));
      void'(check(walk_if.busy === (variant == 0), "bench timing of busy"));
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
    send(c_validate(1'b0));
    send(c_budget(511));
    send(c_run(1));
    wait_quiet();
    expect_log(32'h4260_0000, "SET_BUDGET 512");
    expect_log(w_val(1'b1, 1'b0, 1'b0, 4'd0, 0, 0), "VALIDATE at budget 0");
    for (int i = 0; i < 100; i++) begin
      send(with_reserved(c_budget(rnd(0, 600))));
      if (i % 10 == 0) send(c_run(1));
      if (i % 7 == 0) send(c_read(1'(rnd(0, 1)), IT_BUDGET));
    end
    wait_quiet();
  endtask

  task automatic t_lin();
    gap_pct  = 0;
    hold_pct = 30;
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
    expect_log(w_status(1, 0, 1, 2'd1, 8, 0, 0, 0, 0, 0, 0), "STATUS running");
    send(c_lin(3));
    wait_drained();
    @(posedge clk);
    lin_alarm  <= 1'b1;
    lin_cnt    <= 6'd63;
    walk_stray <= 7'd127;
    walk_state <= 2'd2;
    walk_fail  <= 1'b1;
    @(posedge clk);
    send(c_op(OP_STATUS));
    wait_drained();
    expect_log(w_status(1, 0, 1, 2'd2, 8, 1, 1, 1, 0, 63, 127), "STATUS levels");
    wait_quiet();
    // Random levels, frozen around each STATUS.
    env_random = 1'b1;
    status_spacing = 1'b1;
    run_len_min = 20;
    run_len_max = 80;
    rep_ready_pct = 50;
    for (int i = 0; i < 60; i++) begin
      if (i % 3 == 0) send(c_run(rnd(1, 255), 1'(rnd(0, 1))));
      if (i % 5 == 0) send(c_lin(rnd(0, K_MAX)));
      if (i % 7 == 0) send(c_clear_fail());
      send(c_op(OP_STATUS));
    end
    wait_quiet();
  endtask

  task automatic t_status_after_update();
    // STATUS right behind the command that changed what it reports.
    make_active_valid();  // B active, B validated, A not
    push_val(1'b1, 0, 0, 1);
    send(c_validate(1'b0));
    wait_quiet();
    gap_pct = 0;
    send(c_weight(0, 0, 1));
    send(c_op(OP_STATUS));
    wait_quiet();
    expect_log(w_val(1'b1, 1'b0, 1'b0, 4'd0, 0, 1), "VALIDATE A");
    expect_log(32'hE800_0000, "STATUS right after a write to A: VA cleared");
    send(c_lin(3));
    send(c_op(OP_STATUS));
    wait_quiet();
    expect_log(32'hE801_0000, "STATUS right after SET_LIN 3: armed");
    @(posedge clk);
    lin_alarm <= 1'b1;
    lin_cnt   <= 6'd5;
    @(posedge clk);
    send(c_lin(0));
    send(c_op(OP_STATUS));
    wait_quiet();
    expect_log(32'hE800_0000, "STATUS right after SET_LIN 0: disarmed, alarm and count cleared");
    // fail and the bank-error bit, cleared by the CLEAR_FAIL right before.
    be_force_at = cycle_now + 3;
    repeat (6) @(posedge clk);
    send(c_op(OP_STATUS));
    wait_quiet();
    expect_log(w_status(1, 0, 0, 2'd0, 0, 0, 0, 1, 1, 0, 0), "STATUS after a bank error");
    send(c_clear_fail());
    send(c_op(OP_STATUS));
    wait_quiet();
    expect_log(w_status(1, 0, 0, 2'd0, 0, 0, 0, 0, 0, 0, 0), "STATUS right after CLEAR_FAIL");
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
      send(c_ext(SUB_FIRST_UNKNOWN, i));
      send(c_op(OP_STATUS));
      send(c_run(0));
      send(c_read(0, IT_BUDGET));
      send(c_op(OP_NOP));
    end
    wait_quiet();
    for (int i = 0; i < 40; i++) begin
      expect_log(32'h41F7_0000, "UNKNOWN_OP");
      expect_log(32'hC000_0000, "STATUS");
      expect_log(32'h42B0_0000, "RUN 0");
      expect_log(w_rbudget(BUDGET_RESET), "READ BUDGET");
    end
  endtask

  task automatic t_reset_mid();
    // Reset during a VALIDATE pass.
    val_min = 30;
    val_max = 30;
    send(c_validate(1'b0));
    repeat (10) @(posedge clk);
    apply_reset(2);
    repeat (40) @(posedge clk);
    expect_log_empty("no report after reset");
    // Reset with a swap pending.
    val_min = 0;
    val_max = 3;
    push_val(1'b1, 0, 0, 3);
    send(c_validate(1'b0));
    wait_quiet();
    swap_hold = 1'b1;
    send(c_op(OP_SWAP));
    repeat (10) @(posedge clk);
    apply_reset(1);
    swap_hold = 1'b0;
    repeat (10) @(posedge clk);
    // Reset with an error word and with a READ word held by back-pressure.
    rep_ready_pct = 0;
    send(c_ext(SUB_FIRST_UNKNOWN));
    repeat (10) @(posedge clk);
    apply_reset(3);
    send(c_read(0, IT_LIN_K));
    repeat (10) @(posedge clk);
    apply_reset(1);
    rep_ready_pct = 100;
    // Reset with a commit request held.
    hold_left = 1000;
    send(c_lin(2));
    repeat (10) @(posedge clk);
    void'(check(lin_if.commit, "commit not held while lin_chk withholds commit_ack"));
    apply_reset(2);
    hold_left = 0;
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
    hold_pct = 30;
    perr_pct = 30;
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
    hold_pct = rnd(0, 60);
    perr_pct = rnd(0, 50);
    run_len_min = 2;
    run_len_max = rnd(5, 150);
    val_min = 0;
    val_max = NODES + 1;
    $display(
        "random: rep_ready %0d%%, gaps %0d%%, idle %0d%%, commit hold %0d%%, run up to %0d cycles",
        rep_ready_pct, gap_pct, idle_pct, hold_pct, run_len_max);
    for (int i = 0; i < count; i++) begin
      send(random_cmd());
      while (cmd_q.size() > 8) @(posedge clk);
    end
    wait_quiet();
  endtask

  // ---------------------------------------------------------------- tests of the release features
  task automatic load_known_tree();
    // Bank B is the shadow bank after reset; bank A keeps its reset contents.
    gap_pct = 0;
    send(c_weight(1, 0, 5));
    send(c_weight(1, 3, 15));
    send(c_yalpha(1, 4'b1011));
    send(c_node(1, 0, 0, 2));
    send(c_node(1, 7, 1, 3));
    send(c_node(1, 31, 0, 1));
    send(c_branch(1, 0, 1, 1, 7));
    send(c_branch(1, 0, 3, 2, 31));
    send(c_branch(1, 7, 0, 2, 4));
    send(c_budget(123));
    send(c_row(0, 24'h00A5C3));
    send(c_row(1, 24'h00FFFF));
    send(c_lin(3));
    send(c_row(0, 24'h001234));
    wait_quiet();
  endtask

  task automatic t_read_items();
    case_t cases[$];
    perr_pct = 0;
    load_known_tree();
    cases = '{
        '{c_read(1, IT_NODE, 0, 0), w_rnode(1, 0, 0, 1, 0, 2), "READ NODE B 0"},
        '{c_read(1, IT_NODE, 0, 7), w_rnode(1, 0, 7, 1, 1, 3), "READ NODE B 7 (sync)"},
        '{c_read(1, IT_NODE, 0, 31), w_rnode(1, 0, 31, 1, 0, 1), "READ NODE B 31"},
        '{c_read(1, IT_NODE, 7, 7, 15, 15), w_rnode(1, 0, 7, 1, 1, 3), "READ NODE, row/y/x unused"},
        '{c_read(0, IT_NODE, 0, 7), w_rnode(0, 0, 7, 0, 0, 0), "READ NODE A 7 (reset)"},
        '{c_read(1, IT_BRANCH, 0, 0, 1), w_rbranch(1, 0, 0, 1, 1, 7), "READ BRANCH B 0 y1"},
        '{c_read(1, IT_BRANCH, 0, 0, 3), w_rbranch(1, 0, 0, 3, 2, 31), "READ BRANCH B 0 y3"},
        '{c_read(1, IT_BRANCH, 0, 0, 2), w_rbranch(1, 0, 0, 2, 0, 0), "READ BRANCH B 0 y2 NONE"},
        '{
            c_read(1, IT_BRANCH, 7, 7, 0, 15),
            w_rbranch(1, 0, 7, 0, 2, 4),
            "READ BRANCH, row/x unused"
        },
        '{c_read(1, IT_WEIGHT, 0, 0, 0, 0), w_rweight(1, 0, 0, 5), "READ WEIGHT B x0"},
        '{
            c_read(1, IT_WEIGHT, 7, 31, 15, 3),
            w_rweight(1, 0, 3, 15),
            "READ WEIGHT, row/node/y unused"
        },
        '{c_read(1, IT_WEIGHT, 0, 0, 0, 1), w_rweight(1, 0, 1, 0), "READ WEIGHT B x1 (0)"},
        '{c_read(0, IT_WEIGHT, 0, 0, 0, 3), w_rweight(0, 0, 3, 0), "READ WEIGHT A x3 (reset)"},
        '{c_read(1, IT_YALPHA), w_ryalpha(1, 0, 11), "READ YALPHA B"},
        '{c_read(1, IT_YALPHA, 7, 31, 15, 15), w_ryalpha(1, 0, 11), "READ YALPHA, fields unused"},
        '{c_read(0, IT_YALPHA), w_ryalpha(0, 0, 0), "READ YALPHA A (reset)"},
        '{c_read(0, IT_BUDGET), w_rbudget(123), "READ BUDGET"},
        '{c_read(1, IT_BUDGET, 7, 31, 15, 15), w_rbudget(123), "READ BUDGET, fields unused"},
        '{c_read(0, IT_LIN_K), w_rlink(0, 0, 3), "READ LIN_K"},
        '{c_read(1, IT_LIN_K, 7, 31, 15, 15), w_rlink(0, 0, 3), "READ LIN_K, fields unused"},
        '{c_read(0, IT_ROW_STAGED, 0), w_rrow(0, 0, 24'h001234), "READ ROW_STAGED 0"},
        '{c_read(1, IT_ROW_STAGED, 1, 31, 15, 15), w_rrow(0, 1, 24'h00FFFF), "READ ROW_STAGED 1"},
        '{
            c_read(0, IT_ROW_ACTIVE, 0),
            w_rrow(1, 0, 24'h0005C3),
            "READ ROW_ACTIVE 0, d >= 3 read 0"
        },
        '{c_read(0, IT_ROW_ACTIVE, 1), w_rrow(1, 1, 24'h000FFF), "READ ROW_ACTIVE 1, d >= 3 read 0"}
    };
    run_cases(cases);
    // Parity-error bits of the read port go into perr.
    perr_pct = 100;
    cases = '{
        '{c_read(1, IT_NODE, 0, 7), w_rnode(1, 1, 7, 1, 1, 3), "READ NODE perr"},
        '{c_read(1, IT_BRANCH, 0, 0, 3), w_rbranch(1, 1, 0, 3, 2, 31), "READ BRANCH perr"},
        '{c_read(1, IT_WEIGHT, 0, 0, 0, 3), w_rweight(1, 1, 3, 15), "READ WEIGHT perr"},
        '{c_read(1, IT_YALPHA), w_ryalpha(1, 1, 11), "READ YALPHA perr"}
    };
    run_cases(cases);
    // A READ holds cmd_ready low until its word is taken.
    rep_ready_pct = 0;
    send(c_read(1, IT_NODE, 0, 0));
    send(c_op(OP_NOP));
    repeat (30) @(posedge clk);
    void'(check(cmd_q.size() == 1 && rep_if.valid, "READ word not held, or the next word taken"));
    rep_ready_pct = 100;
    wait_quiet();
    rep_log.delete();
    // Every item, random fields, random parity bits and back-pressure; words from the model.
    perr_pct = 50;
    rep_ready_pct = 40;
    gap_pct = 20;
    for (int i = 0; i < 400; i++) begin
      send(c_read(
           1'(rnd(
               0, 1
           )),
           3'(i % 8),
           (i % 5 == 0) ? rnd(
               0, 7
           ) : rnd(
               0, L - 1
           ),
           rnd(
               0, 31
           ),
           (i % 7 == 0) ? rnd(
               0, 15
           ) : rnd(
               0, NRESP - 1
           ),
           (i % 6 == 0) ? rnd(
               0, 15
           ) : rnd(
               0, NSYM - 1)
           ));
      if (i % 5 == 0) send(random_cmd());
    end
    wait_quiet();
    $display("READ per item: %p", n_read);
    for (int item = 0; item < 8; item++)
      void'(check(n_read[item] >= 30, $sformatf("item %0d read too rarely", item)));
  endtask

  task automatic t_read_after_update();
    // READ and STATUS right behind the command whose effect they show.
    case_t pairs[$];
    perr_pct = 0;
    gap_pct = 0;
    pairs = '{
        '{c_budget(77), w_rbudget(77), "BUDGET after SET_BUDGET"},
        '{c_node(1, 5, 1, 3), w_rnode(1, 0, 5, 1, 1, 3), "NODE after WR_NODE"},
        '{c_branch(1, 5, 2, 2, 9), w_rbranch(1, 0, 5, 2, 2, 9), "BRANCH after WR_BRANCH"},
        '{c_branch(1, 5, 1, 0, 255), w_rbranch(1, 0, 5, 1, 0, 0), "BRANCH after WR_BRANCH NONE"},
        '{c_node(1, 5, 0, 1), w_rbranch(1, 0, 5, 2, 0, 0), "BRANCH after WR_NODE: NONE"},
        '{c_weight(1, 2, 13), w_rweight(1, 0, 2, 13), "WEIGHT after SET_WEIGHT"},
        '{c_yalpha(1, 10), w_ryalpha(1, 0, 10), "YALPHA after SET_YALPHA"},
        '{c_clear(1), w_rnode(1, 0, 5, 0, 0, 0), "NODE after CLEAR"},
        '{c_clear(1), w_rweight(1, 0, 2, 0), "WEIGHT after CLEAR"},
        '{c_row(1, 24'h00C0DE), w_rrow(0, 1, 24'h00C0DE), "ROW_STAGED after SET_LIN_ROW"},
        '{c_lin(2), w_rrow(1, 1, 24'h0000DE), "ROW_ACTIVE after SET_LIN 2"},
        '{c_lin_test(2), w_rlink(2, 1, 2), "LIN_K after LIN_TEST"},
        '{c_lin_test(1), w_rlink(1, 1, 2), "LIN_K after a second LIN_TEST: replaced"},
        '{c_lin(4), w_rlink(0, 0, 4), "LIN_K after SET_LIN: injection cancelled"},
        '{c_lin(0), w_rrow(1, 1, 24'h000000), "ROW_ACTIVE after SET_LIN 0"},
        '{c_lin(0), w_rlink(0, 0, 0), "LIN_K after SET_LIN 0"}
    };
    foreach (pairs[i]) begin
      logic [31:0] rd;
      case (pairs[i].want[29:27])
        3'd1: rd = c_read(1, IT_NODE, 0, pairs[i].want[20:16]);
        3'd2: rd = c_read(1, IT_BRANCH, 0, pairs[i].want[20:16], pairs[i].want[15:12]);
        3'd3: rd = c_read(1, IT_WEIGHT, 0, 0, 0, pairs[i].want[11:8]);
        3'd4: rd = c_read(1, IT_YALPHA);
        3'd5: rd = c_read(0, (pairs[i].want[26:24] == 3'd0) ? IT_BUDGET : IT_LIN_K);
        3'd6: rd = c_read(0, IT_ROW_STAGED, pairs[i].want[26:24]);
        default: rd = c_read(0, IT_ROW_ACTIVE, pairs[i].want[26:24]);
      endcase
      send(pairs[i].cmd);
      send(rd);
      wait_quiet();
      expect_log(pairs[i].want, pairs[i].what);
      expect_log_empty(pairs[i].what);
    end
  endtask

  task automatic t_validate_active();
    make_active_valid();  // B active and validated, A not
    // A re-check of the active bank: report with BK = active bank, RC = 1; start_active = 1.
    push_val(1'b1, 0, 0, 7);
    send(with_reserved(c_validate(1'b1)));
    send(c_op(OP_STATUS));
    wait_quiet();
    expect_log(w_val(1'b1, 1'b1, 1'b1, 4'd0, 0, 7), "re-check pass of B");
    expect_log(w_status(1, 0, 1, 0, 0, 0, 0, 0, 0, 0, 0), "STATUS after the re-check pass");
    // A failed re-check clears the active flag (RUN is refused) and, for PARITY, sets BE.
    push_val(1'b0, 5, 9, 0);
    send(c_validate(1'b1));
    send(c_op(OP_STATUS));
    send(c_run(1));
    wait_quiet();
    expect_log(w_val(1'b0, 1'b1, 1'b1, VF_PARITY, 9, 0), "re-check PARITY fail of B");
    expect_log(w_status(1, 0, 0, 0, 0, 0, 0, 0, 1, 0, 0), "STATUS after PARITY: VB 0, BE 1");
    expect_log(w_err(R_NOTREE, OP_RUN, 4'd0), "RUN after a failed re-check");
    // A passing re-check does not make the active bank usable again.
    push_val(1'b1, 0, 0, 7);
    send(c_validate(1'b1));
    send(c_run(1));
    wait_quiet();
    expect_log(w_val(1'b1, 1'b1, 1'b1, 4'd0, 0, 7), "re-check pass of B");
    expect_log(w_err(R_NOTREE, OP_RUN, 4'd0), "RUN after a pass on the active bank");
    send(c_clear_fail());
    send(c_op(OP_STATUS));
    wait_quiet();
    expect_log(w_status(1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0), "STATUS after CLEAR_FAIL: BE 0");
    // The shadow bank A: BK = 0, RC = 0; TABLE_PARITY sets BE, BAD_SYMBOL does not.
    push_val(1'b0, 6, 0, 0);
    send(c_validate(1'b0));
    send(c_op(OP_STATUS));
    wait_quiet();
    expect_log(w_val(1'b0, 1'b0, 1'b0, VF_TABLE_PARITY, 0, 0), "TABLE_PARITY fail of A");
    expect_log(w_status(1, 0, 0, 0, 0, 0, 0, 0, 1, 0, 0), "STATUS after TABLE_PARITY: BE 1");
    send(c_clear_fail());
    push_val(1'b0, 1, 3, 0);
    send(c_validate(1'b0));
    send(c_op(OP_STATUS));
    wait_quiet();
    expect_log(w_val(1'b0, 1'b0, 1'b0, 4'd1, 3, 0), "BAD_SYMBOL fail of A");
    expect_log(w_status(1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0), "STATUS after BAD_SYMBOL: BE 0");
    // Validate A, swap it in, re-check it while a RUN is in progress.
    push_val(1'b1, 0, 0, 2);
    send(c_validate(1'b0));
    send(c_op(OP_SWAP));
    run_len_min = 100;
    run_len_max = 100;
    send(c_run(5));
    push_val(1'b0, 5, 4, 0);
    send(c_validate(1'b1));
    wait_drained();
    expect_log(w_val(1'b1, 1'b0, 1'b0, 4'd0, 0, 2), "VALIDATE pass of A");
    expect_log(w_val(1'b0, 1'b0, 1'b1, VF_PARITY, 4, 0), "re-check of A during a RUN");
    wait_quiet();
    // Random results on both operands.
    rep_ready_pct = 50;
    for (int i = 0; i < 60; i++) begin
      send(c_validate(1'(rnd(0, 1))));
      if (i % 4 == 0) send(c_op(OP_STATUS));
      if (i % 6 == 0) send(c_clear_fail());
    end
    wait_quiet();
  endtask

  task automatic t_run_quiet();
    make_active_valid();
    run_len_min = 5;
    run_len_max = 20;
    for (int i = 0; i < 40; i++) begin
      logic [31:0] word;
      word = c_run(rnd(1, 255), 1'(i % 2));
      send((i % 3 == 0) ? with_reserved(word) : word);
      wait_quiet();
    end
    send(c_run(1, 1'b1));
    send(c_op(OP_STATUS));
    wait_quiet();
    void'(check(rep_log.size() == 1 && rep_log[0][31:30] == 2'b11, "STATUS behind a quiet RUN"));
  endtask

  task automatic t_clear_fail();
    int taken;
    make_active_valid();
    // fail from a non-OK verdict.
    nok_force_at = cycle_now + 3;
    repeat (6) @(posedge clk);
    send(c_op(OP_STATUS));
    send(with_reserved(c_clear_fail()));
    send(c_op(OP_STATUS));
    wait_quiet();
    expect_log(w_status(1, 0, 1, 0, 0, 0, 0, 1, 0, 0, 0), "fail set");
    expect_log(w_status(1, 0, 1, 0, 0, 0, 0, 0, 0, 0, 0), "fail cleared");
    // A bank error sets BE (and the walker's fail); CLEAR_FAIL clears both.
    be_force_at = cycle_now + 3;
    repeat (6) @(posedge clk);
    send(c_op(OP_STATUS));
    send(c_clear_fail());
    send(c_op(OP_STATUS));
    wait_quiet();
    expect_log(w_status(1, 0, 0, 0, 0, 0, 0, 1, 1, 0, 0), "bank error");
    expect_log(w_status(1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0), "bank error cleared");
    // A bank error strobe in the cycle of the fail_clr strobe: the set wins, BE stays 1. (The
    // walker model's fail rose at the edge before its strobe, so the clear takes it down.)
    for (int offset = -1; offset <= 1; offset++) begin
      be_force_at = cycle_now + 2 + offset;
      send_now(c_clear_fail(), taken);
      void'(check(taken == be_force_at - 1 - offset, "bench timing of CLEAR_FAIL"));
      repeat (3) @(posedge clk);
      send(c_op(OP_STATUS));
      wait_quiet();
      expect_log(w_status(1, 0, 0, 0, 0, 0, 0, (offset >= 1), (offset >= 0), 0, 0), $sformatf(
                 "bank error %0d cycles from fail_clr", offset));
      send(c_clear_fail());
      wait_quiet();
    end
    // CLEAR_FAIL with nothing set, at one word per cycle.
    gap_pct = 0;
    for (int i = 0; i < 20; i++) send(with_reserved(c_clear_fail()));
    send(c_op(OP_STATUS));
    wait_quiet();
    expect_log(w_status(1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0), "after 20 CLEAR_FAIL");
  endtask

  task automatic t_lin_test();
    case_t cases[$];
    // Disarmed after reset: RANGE is checked before NOT_ARMED.
    cases = '{
        '{c_lin_test(1), w_err(R_NOTARMED, OP_EXT, SUB_LIN_TEST), "LIN_TEST disarmed"},
        '{c_lin_test(3), w_err(R_NOTARMED, OP_EXT, SUB_LIN_TEST), "LIN_TEST 3 disarmed"},
        '{c_lin_test(0), w_err(R_RANGE, OP_EXT, SUB_LIN_TEST), "LIN_TEST 0 disarmed: RANGE"},
        '{c_lin_test(4), w_err(R_RANGE, OP_EXT, SUB_LIN_TEST), "LIN_TEST bit L disarmed: RANGE"},
        '{c_lin_test(8'h80), w_err(R_RANGE, OP_EXT, SUB_LIN_TEST), "LIN_TEST bit 7: RANGE"}
    };
    run_cases(cases);
    send(c_lin(1));
    wait_quiet();
    for (int bits = 1; bits < 2 ** L; bits++) accept_case(c_lin_test(bits), "LIN_TEST armed");
    for (int i = 0; i < 10; i++) accept_case(with_reserved(c_lin_test(rnd(1, 3))), "reserved bits");
    accept_case(c_lin_test(2), "LIN_TEST 2");
    // Rejected LIN_TEST words leave the armed injection as it was.
    cases = '{
        '{c_lin_test(4), w_err(R_RANGE, OP_EXT, SUB_LIN_TEST), "LIN_TEST bit L armed: RANGE"},
        '{c_lin_test(0), w_err(R_RANGE, OP_EXT, SUB_LIN_TEST), "LIN_TEST 0 armed: RANGE"},
        '{c_read(0, IT_LIN_K), w_rlink(2, 1, 1), "LIN_K: injection of LIN_TEST 2 armed"}
    };
    run_cases(cases);
    send(c_lin(0));
    wait_quiet();
    cases = '{
        '{c_lin_test(2), w_err(R_NOTARMED, OP_EXT, SUB_LIN_TEST), "LIN_TEST after SET_LIN 0"}
    };
    run_cases(cases);
  endtask

  task automatic t_check_order();
    case_t cases[$];
    // After reset: A active, no bank validated, lin_chk disarmed, walker idle.
    cases = '{
        '{c_weight(0, 4, 1), w_err(R_RANGE, OP_WEIGHT, 0), "active bank and x range: RANGE"},
        '{c_node(0, 1, 0, 7), w_err(R_RANGE, OP_NODE, 0), "WR_NODE active bank, x=7: RANGE"},
        '{c_branch(0, 0, 7, 3, 0), w_err(R_RANGE, OP_BRANCH, 0), "WR_BRANCH active, y/kind: RANGE"},
        '{c_yalpha(0, 16'h100), w_err(R_RANGE, OP_YALPHA, 0), "SET_YALPHA active, bit 8: RANGE"},
        '{c_weight(0, 1, 1), w_err(R_ACTIVE, OP_WEIGHT, 0), "SET_WEIGHT active bank"},
        '{c_lin_test(0), w_err(R_RANGE, OP_EXT, 1), "LIN_TEST 0 while disarmed: RANGE"},
        '{c_lin_test(1), w_err(R_NOTARMED, OP_EXT, 1), "LIN_TEST while disarmed"},
        '{c_ext(7, 24'hFFFFFF), w_err(R_UNKNOWN, OP_EXT, 7), "sub 7, all bits: UNKNOWN_OP"},
        '{c_ext(15, 24'h000000), w_err(R_UNKNOWN, OP_EXT, 15), "sub 15: UNKNOWN_OP"},
        '{c_run(0), w_err(R_RANGE, OP_RUN, 0), "RUN 0 with no tree: RANGE"},
        '{c_run(1), w_err(R_NOTREE, OP_RUN, 0), "RUN with no tree"},
        '{c_op(OP_SWAP), w_err(R_NOTVAL, OP_SWAP, 0), "SWAP of an unvalidated bank"},
        '{c_read(1, IT_BRANCH, 0, 0, 9), w_err(R_RANGE, OP_READ, 0), "READ BRANCH y=9"},
        '{c_read(0, IT_ROW_ACTIVE, 5), w_err(R_RANGE, OP_READ, 0), "READ ROW_ACTIVE row 5"},
        '{c_lin(9), w_err(R_RANGE, OP_LIN, 0), "SET_LIN 9"},
        '{c_row(3, 0), w_err(R_RANGE, OP_ROW, 0), "SET_LIN_ROW row 3"}
    };
    run_cases(cases);
    // A RUN in progress: RANGE before BUSY, BUSY before NO_TREE.
    make_active_valid();
    run_len_min = 400;
    run_len_max = 400;
    send(c_run(5));
    wait_drained();
    cases = '{
        '{c_run(0), w_err(R_RANGE, OP_RUN, 0), "RUN 0 while busy: RANGE"},
        '{c_run(1, 1'b1), w_err(R_BUSY, OP_RUN, 0), "quiet RUN while busy"},
        '{c_branch(1, 0, 0, 1, 40), w_err(R_RANGE, OP_BRANCH, 0), "WR_BRANCH active B CHILD 40"}
    };
    run_cases(cases);
    be_force_at = cycle_now + 3;  // the active bank loses its flag while the RUN goes on
    repeat (6) @(posedge clk);
    cases = '{'{c_run(2), w_err(R_BUSY, OP_RUN, 0), "RUN while busy, no tree: BUSY"}};
    run_cases(cases);
    wait_quiet();
    cases = '{'{c_run(2), w_err(R_NOTREE, OP_RUN, 0), "RUN idle, no tree"}};
    run_cases(cases);
  endtask

  task automatic t_commit_wait();
    int taken;
    // lin_chk withholds commit_ack: commit and commit_k held, cmd_ready low, nothing taken.
    hold_left = 25;
    send(c_lin(3));
    send(c_op(OP_NOP));
    send(c_op(OP_STATUS));
    repeat (15) @(posedge clk);
    void'(check(lin_if.commit && lin_if.commit_k == 4'd3, "commit/commit_k not held"));
    void'(check(cmd_q.size() == 2 && !cmd_ready, "a command was taken behind a waiting SET_LIN"));
    wait_quiet();
    expect_log(32'hC001_0000, "STATUS after the delayed commit: armed");
    // No wait: taken in e, commit_ack in e+1, cmd_ready high in e+2 (checked by the monitor).
    for (int k = 0; k <= K_MAX; k++) begin
      send_now(c_lin(k), taken);
      @(posedge clk);
      void'(check(
          lin_if.commit && lin_if.commit_ack && !cmd_ready,
          "commit not requested and acknowledged in e+1"
      ));
      @(posedge clk);
      void'(check(!lin_if.commit && cmd_ready, "cmd_ready not high in e+2"));
    end
    // Every wait length from 1 to 12 cycles, with commands queued behind.
    for (int wait_len = 1; wait_len <= 12; wait_len++) begin
      hold_left = wait_len;
      send(c_lin(wait_len % (K_MAX + 1)));
      send(c_read(0, IT_LIN_K));
      wait_quiet();
      expect_log(w_rlink(0, 0, wait_len % (K_MAX + 1)), $sformatf(
                 "LIN_K after a %0d-cycle wait", wait_len));
    end
    $display("longest commit wait: %0d cycles", commit_wait_max);
    // Random withholding in a stream of other commands.
    hold_pct = 60;
    gap_pct = 10;
    rep_ready_pct = 60;
    for (int i = 0; i < 200; i++) begin
      send(c_lin(rnd(0, K_MAX)));
      if (i % 3 == 0) send(c_row(rnd(0, L - 1), rnd(0, 2 ** MASK_W - 1)));
      if (i % 4 == 0)
        send(c_read(0, 3'(rnd(0, 7)), rnd(0, L - 1), rnd(0, 31), rnd(0, 3), rnd(0, 3)));
      if (i % 5 == 0) send(c_lin_test(rnd(1, 3)));
    end
    wait_quiet();
  endtask

  // ---------------------------------------------------------------- tests of release 2.0
  task automatic t_ext_cmds();
    int start;
    int took;
    // TRACE_MODE, IRQ_MASK, IRQ_CLEAR and SET_PERIOD leave cmd_ready high: one word per cycle,
    // each strobe in the cycle after its word with that word's payload (monitor).
    gap_pct = 0;
    for (int i = 0; i < 200; i++) begin
      case (i % 4)
        0: send(with_reserved(c_trace_mode(i % 4)));
        1: send(with_reserved(c_irq_mask(rnd(0, 2 ** IRQ_BITS - 1))));
        2: send(with_reserved(c_irq_clear(rnd(0, 2 ** IRQ_BITS - 1))));
        default:
        send(with_reserved(
             c_period(
                 (i % 3 == 0) ? PERIOD_MIN : ((i % 3 == 1) ? 24'hFF_FFFF : rnd(
                     PERIOD_MIN, 1 << 23)))
             ));
      endcase
    end
    @(posedge clk);
    start = cycle_now;
    wait_drained();
    took = cycle_now - start - 4;
    $display("2.0 commands: 200 words in %0d cycles", took);
    void'(check(took <= 210, "2.0 commands not at one word per cycle"));
    expect_log_empty("2.0 command stream");
    // Each command's effect shows in a READ_EXT right behind it.
    send(c_period(12345));
    send(c_read_ext(4));
    send(c_irq_mask(9'h1A5));
    send(c_read_ext(3));
    send(c_trace_mode(2));
    send(c_read_ext(8));
    send(c_period(PERIOD_MIN));
    send(c_read_ext(4));
    wait_quiet();
    expect_log(w_ext(4, 24'd12345), "PERIOD after SET_PERIOD");
    expect_log(w_ext(3, x_irq(|(irq_status & 9'h1A5), 9'h1A5, irq_status)), "IRQ after IRQ_MASK");
    expect_log(w_ext(8, x_state2(0, 0, per_stop, 2'd2, 0, 0, 0, per_count)),
               "STATE2 after TRACE_MODE");
    expect_log(32'h5400_0040, "PERIOD 64 (hand: 54000040)");
  endtask

  task automatic t_ext_range();
    // IRQ_MASK and IRQ_CLEAR: a bit at or above 9; SET_PERIOD below 64; READ_EXT item above 8
    // and a TRACE_ENTRY index at or above NODES. UNKNOWN_OP comes before RANGE.
    send(c_irq_mask(9'h0F0));
    send(c_period(1000));
    wait_quiet();
    for (int b = IRQ_BITS; b < 16; b++) begin
      range_case(c_irq_mask((1 << b) | 1), $sformatf("IRQ_MASK bit %0d", b));
      range_case(c_irq_clear((1 << b) | 2), $sformatf("IRQ_CLEAR bit %0d", b));
    end
    accept_case(c_irq_mask(9'h1FF), "IRQ_MASK all nine");
    accept_case(c_irq_clear(9'h1FF), "IRQ_CLEAR all nine");
    accept_case(c_irq_mask(9'h0F0), "IRQ_MASK 0F0");
    range_case(c_period(0), "SET_PERIOD 0");
    range_case(c_period(1), "SET_PERIOD 1");
    range_case(c_period(PERIOD_MIN - 1), "SET_PERIOD 63");
    range_case(with_reserved(c_period(0)), "SET_PERIOD 0");
    accept_case(c_period(1000), "SET_PERIOD 1000");
    for (int item = XI_LAST + 1; item < 16; item++)
      range_case(c_read_ext(item), $sformatf("READ_EXT item %0d", item));
    for (int index = NODES; index < 32; index++)
      range_case(c_read_ext(2, index), $sformatf("READ_EXT TRACE_ENTRY index %0d", index));
    for (int sub = SUB_FIRST_UNKNOWN; sub < 16; sub++) begin
      send(c_ext(sub, 24'h000001));  // a payload that no 2.0 check would accept or refuse
      wait_quiet();
      expect_log(w_err(R_UNKNOWN, OP_EXT, 4'(sub)), $sformatf("sub %0d: UNKNOWN_OP", sub));
    end
    // The index is checked only for TRACE_ENTRY.
    for (int item = 0; item <= XI_LAST; item++) begin
      if (item == 2) continue;
      send(c_read_ext(item, 31));
      wait_quiet();
      void'(check(
          rep_log.size() == 1 && rep_log[0][31:28] == 4'h5,
          $sformatf(
              "READ_EXT item %0d with index 31 refused", item)
      ));
      rep_log.delete();
    end
    // A rejected word changes no unit's state: the period and the mask are as before.
    send(c_read_ext(4));
    send(c_read_ext(3));
    wait_quiet();
    expect_log(w_ext(4, 24'd1000), "PERIOD after rejected SET_PERIODs");
    expect_log(w_ext(3, x_irq(|(irq_status & 9'h0F0), 9'h0F0, irq_status)),
               "mask after rejected IRQ_MASKs");
    $display("READ_EXT per item: %p", n_xread);
  endtask

  task automatic t_read_ext();
    // Out of reset: period 2^24-1, nothing kept, every source masked (hand-built words).
    send(c_read_ext(4));
    send(c_read_ext(0));
    send(c_read_ext(1));
    send(c_read_ext(2, 0));
    send(c_read_ext(3));
    send(c_read_ext(5));
    send(c_read_ext(8));
    wait_quiet();
    expect_log(32'h54FF_FFFF, "PERIOD after reset (hand: 54FFFFFF)");
    expect_log(32'h5000_0000, "TRACE_HDR with nothing kept (hand: 50000000)");
    expect_log(32'h5100_0000, "TRACE_VERDICT with nothing kept");
    rep_log.pop_front();  // TRACE_ENTRY: the masked word is checked by the monitor
    expect_log(32'h5300_0000, "IRQ after reset (hand: 53000000)");
    expect_log(32'h5500_0000, "PER_DONE after reset");
    expect_log(32'h5800_0000, "STATE2 after reset");
    // With no trace kept every field but the mode is 0 (spec, "Result words").
    send(c_trace_mode(1));
    wait_quiet();
    send(c_read_ext(0));
    wait_quiet();
    expect_log(32'h5040_0000, "TRACE_HDR in FIRST_FAIL with nothing kept (hand: 50400000)");
    send(c_trace_mode(0));
    wait_quiet();
    // A kept trace and unit levels set by the bench: every item and every entry, from the
    // models' values (monitor).
    @(negedge clk);
    tr_kept = 1'b1;
    tr_frozen = 1'b1;
    tr_mode = 2'd1;
    tr_seq = 2'd3;
    tr_status = 3'd6;
    tr_leaf = VAL_W'(2 ** VAL_W - 1);
    tr_sum = SUM_W'(2 ** SUM_W - 2);
    tr_len = STEP_W'((NODES > 3) ? NODES - 3 : 1);
    tr_index = RUN_W'(2 ** RUN_W - 1);
    tr_recording = 1'b1;
    for (int i = 0; i < NODES; i++) tr_entries[i] = tr_entry_t'($urandom());
    irq_status = 9'h155;
    per_done   = 24'hFF_FFFF;
    per_failed = 24'h12_3456;
    per_over   = 24'h00_0001;
    for (int i = 0; i < NODES; i++) send(c_read_ext(2, i));
    for (int item = 0; item <= XI_LAST; item++) send(c_read_ext(item, NODES - 1));
    wait_quiet();
    rep_log.delete();
    // Random levels and traces, READ_EXT between random commands.
    env_random = 1'b1;
    status_spacing = 1'b1;
    rep_ready_pct = 50;
    tr_keep_pm = 50;
    per_end_pm = 10;
    for (int i = 0; i < 300; i++) begin
      send(c_read_ext(rnd(0, XI_LAST), rnd(0, NODES - 1)));
      if (i % 3 == 0) send(random_cmd());
    end
    wait_quiet();
    $display("READ_EXT per item: %p", n_xread);
    for (int item = 0; item <= XI_LAST; item++)
      void'(check(n_xread[item] >= 20, $sformatf("READ_EXT item %0d too rarely", item)));
  endtask

  task automatic t_periodic();
    case_t cases[$];
    int n5;
    int n2;
    // RUN counts legal at every RUN_W.
    n5 = (2 ** RUN_W - 1 < 5) ? 2 ** RUN_W - 1 : 5;
    n2 = (2 ** RUN_W - 1 < 2) ? 1 : 2;
    make_active_valid();
    run_len_min = 300;
    run_len_max = 300;
    // A periodic RUN: run_start with run_periodic, and arm with its count and stop (monitor).
    send(c_run(n5, 1'b0, 1'b1, 1'b1));
    wait_drained();
    void'(check(per_if.active === 1'b1, "periodic check not armed"));
    cases = '{
        '{c_run(0, 1'b0, 1'b1), w_err(R_RANGE, OP_RUN, 0), "periodic RUN 0: RANGE first"},
        '{c_run(1), w_err(R_PERIODIC, OP_RUN, 0), "RUN while a check is active"},
        '{c_run(n2, 1'b1), w_err(R_PERIODIC, OP_RUN, 0), "quiet RUN while a check is active"},
        '{c_run(n2, 1'b0, 1'b1), w_err(R_PERIODIC, OP_RUN, 0), "periodic RUN while active"},
        '{c_read_ext(8), w_ext(8, x_state2(1, 0, 1, 0, 0, 0, 0, n5)), "STATE2 of the check"}
    };
    run_cases(cases);
    // Every other command runs during the check: writes, VALIDATE, READ, STATUS, SWAP.
    push_val(1'b1, 0, 0, 1);
    send(c_node(0, 1, 0, 1));
    send(c_validate(1'b0));
    send(c_read(0, IT_NODE, 0, 1));
    send(c_op(OP_SWAP));
    send(c_op(OP_STATUS));
    wait_drained();
    expect_log(w_val(1'b1, 1'b0, 1'b0, 4'd0, 0, 1), "VALIDATE during the check");
    void'(rep_log.pop_front());
    void'(check(rep_log.size() == 1 && rep_log[0][31:30] == 2'b11, "STATUS during the check"));
    rep_log.delete();
    // PERIODIC before NO_TREE: the active bank loses its flag while the check runs.
    be_force_at = cycle_now + 3;
    repeat (6) @(posedge clk);
    cases = '{'{c_run(1), w_err(R_PERIODIC, OP_RUN, 0), "RUN, check active, no tree"}};
    run_cases(cases);
    // ABORT drives run_abort and period_tmr's abort together; the check ends at once, the RUN
    // still runs (the walker model ends it two cycles later), so a RUN right behind is BUSY.
    // A RUN taken in the strobe cycle still sees the check active: PERIODIC.
    gap_pct = 0;
    send(c_op(OP_ABORT));
    send(c_op(OP_NOP));
    send(c_run(1));
    wait_drained();
    void'(check(per_if.active === 1'b0, "ABORT did not end the check"));
    expect_log(w_err(R_BUSY, OP_RUN, 0), "RUN two cycles after ABORT, RUN still going");
    wait_quiet();
    make_active_valid();
    gap_pct = 0;
    send(c_run(n2, 1'b0, 1'b1));
    wait_drained();
    send(c_op(OP_ABORT));
    send(c_run(1));
    wait_drained();
    expect_log(w_err(R_PERIODIC, OP_RUN, 0), "RUN in the cycle of the aborts: still active");
    wait_quiet();
    make_active_valid();
    // A RUN in the cycle after an accepted periodic RUN word: PERIODIC (before BUSY).
    run_len_min = 30;
    run_len_max = 30;
    gap_pct = 0;
    send(c_run(n2, 1'b0, 1'b1));
    send(c_run(1));
    wait_drained();
    expect_log(w_err(R_PERIODIC, OP_RUN, 0), "RUN right behind a periodic RUN word");
    send(c_op(OP_ABORT));
    wait_quiet();
    // A periodic RUN with stop = 0 and the quiet and reserved bits at random.
    for (int i = 0; i < 8; i++) begin
      send(with_reserved(c_run(rnd(1, 2 ** RUN_W - 1), 1'(rnd(0, 1)), 1'b1, 1'(i % 2))));
      repeat (rnd(1, 40)) @(posedge clk);
      send(c_op(OP_ABORT));
      wait_quiet();
    end
    expect_log_empty("periodic RUNs");
    // ABORT with nothing running: the strobes are optional; both or neither (monitor).
    send(c_op(OP_ABORT));
    wait_quiet();
    $display("PERIODIC errors: %0d", n_periodic_err);
  endtask

  task automatic t_irq_events();
    int errors_before;
    // ERROR: one event per error word, in the cycle before the word (monitor); VALIDATE_DONE
    // with done; BANK_ERROR at the edge BE is set.
    for (int i = 0; i < 10; i++) begin
      push_val(1'(i % 2), (i % 2) ? 0 : (i % 3 == 0 ? VF_PARITY : 1), i % NODES, 0);
      send(c_validate(1'(i % 3 == 0)));
    end
    wait_quiet();
    rep_log.delete();
    make_active_valid();
    be_force_at = cycle_now + 3;
    repeat (6) @(posedge clk);
    send(c_op(OP_STATUS));
    wait_quiet();
    expect_log(w_status(1, 0, 0, 0, 0, 0, 0, 1, 1, 0, 0), "STATUS after a bank error");
    errors_before = n_error_evt;
    strict_error_evt = 1'b1;
    rep_ready_pct = 30;
    for (int i = 0; i < 20; i++) begin
      send(c_ext(rnd(SUB_FIRST_UNKNOWN, 15)));
      send(c_period(rnd(0, PERIOD_MIN - 1)));
      send(c_op(OP_SWAP));
      send(c_op(OP_NOP));
    end
    wait_quiet();
    void'(check(
        n_error_evt == errors_before + 60,
        $sformatf(
            "%0d ERROR events for 60 error words", n_error_evt - errors_before)
    ));
    rep_log.delete();
  endtask

  // The bench's result word layouts against the package's word builders, which the RTL uses:
  // both are written from the specification's diagrams.
  task automatic t_layouts();
    for (int i = 0; i < 2000; i++) begin
      logic [31:0] r;
      r = $urandom();
      void'(check_eq(
          twig_seq_pkg::make_error(
              r[3:0], r[7:4], r[11:8]
          ),
          w_err(
              r[3:0], r[7:4], r[11:8]
          ),
          "make_error"
      ));
      void'(check_eq(
          twig_seq_pkg::make_validate(
              r[0], r[1], r[2], r[6:3], r[11:7], r[24:12]
          ),
          w_val(
              r[0], r[1], r[2], r[6:3], r[11:7], r[24:12]
          ),
          "make_validate"
      ));
      void'(check_eq(
          twig_seq_pkg::make_read_node(
              r[0], r[1], r[6:2], r[7], r[8], r[12:9]
          ),
          w_rnode(
              r[0], r[1], r[6:2], r[7], r[8], r[12:9]
          ),
          "make_read_node"
      ));
      void'(check_eq(
          twig_seq_pkg::make_read_branch(
              r[0], r[1], r[6:2], r[10:7], r[12:11], r[20:13]
          ),
          w_rbranch(
              r[0], r[1], r[6:2], r[10:7], r[12:11], r[20:13]
          ),
          "make_read_branch"
      ));
      void'(check_eq(
          twig_seq_pkg::make_read_weight(
              r[0], r[1], r[5:2], r[13:6]
          ),
          w_rweight(
              r[0], r[1], r[5:2], r[13:6]
          ),
          "make_read_weight"
      ));
      void'(check_eq(
          twig_seq_pkg::make_read_yalpha(
              r[0], r[1], r[17:2]
          ),
          w_ryalpha(
              r[0], r[1], r[17:2]
          ),
          "make_read_yalpha"
      ));
      void'(check_eq(
          twig_seq_pkg::make_read_budget(r[15:0]), w_rbudget(r[15:0]), "make_read_budget"
      ));
      void'(check_eq(
          twig_seq_pkg::make_read_lin_k(
              r[7:0], r[8], r[12:9]
          ),
          w_rlink(
              r[7:0], r[8], r[12:9]
          ),
          "make_read_lin_k"
      ));
      void'(check_eq(
          twig_seq_pkg::make_read_row(
              r[0], r[3:1], r[27:4]
          ),
          w_rrow(
              r[0], r[3:1], r[27:4]
          ),
          "make_read_row"
      ));
    end
    // The specification's worked answer to the customer example's VALIDATE.
    void'(check_eq(w_val(1'b1, 1'b1, 1'b0, 4'd0, 0, 3), 32'h8600_0003, "VALIDATE pass B 3"));
  endtask

  // ---------------------------------------------------------------- main
  initial begin
    int count;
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
    perr_pct = 0;
    hold_pct = 0;
    hold_left = 0;
    env_random = 1'b0;
    status_spacing = 1'b0;
    be_force_at = -1;
    nok_force_at = -1;
    per_end_pm = 20;
    tr_keep_pm = 20;
    strict_error_evt = 1'b0;
    err_balance = 0;
    max_reopen = 0;
    commit_wait_max = 0;
    n_probes = 0;
    rst_prev = 1'b1;
    if (!$value$plusargs("test=%s", test_name)) fatal_error("no +test=<name>");
    test_start(test_name);
    if (!$value$plusargs("count=%d", count)) count = 2000;
    cr.wait_cycles(4);
    cr.rst_n = 1'b1;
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
      "read_items": t_read_items();
      "read_after_update": t_read_after_update();
      "validate_active": t_validate_active();
      "run_quiet": t_run_quiet();
      "clear_fail": t_clear_fail();
      "lin_test": t_lin_test();
      "check_order": t_check_order();
      "commit_wait": t_commit_wait();
      "layouts": t_layouts();
      "ext_cmds": t_ext_cmds();
      "ext_range": t_ext_range();
      "read_ext": t_read_ext();
      "periodic": t_periodic();
      "irq_events": t_irq_events();
      default: fatal_error($sformatf("unknown test %s", test_name));
    endcase
    wait_drained();
    void'(check(
        err_balance == 0, $sformatf("%0d ERROR events without an error word", err_balance)
    ));
    $display("commands taken per opcode: %p", n_taken);
    $display("accepted per opcode: %p", n_accept);
    $display("errors per reason: %p, per 0xF sub-opcode: %p", n_err, n_sub_err);
    $display("longest cmd_ready reopen after a report: %0d cycles", max_reopen);
    $display("%0d same-cycle independence probes", n_probes);
    test_finish(20);
  end
endmodule

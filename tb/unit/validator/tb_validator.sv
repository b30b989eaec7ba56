// tb_validator: unit bench of the validator. A two-bank model with parity bits drives
// val_bank_if, a driver sends start (shadow or active bank) and READ requests on ctl_val_if, and
// every result is checked against a reference validator written from doc/spec.rst ("validator").
module tb_validator #(
    parameter int X_W = 2,
    parameter int Y_W = 2,
    parameter int NODES = 32,
    parameter int W_W = 4,
    parameter int LABEL_W = 5
);
  import twig_seq_pkg::*;
  import tb_unit_pkg::*;

  localparam int NODE_W = $clog2(NODES);
  localparam int VAL_W = (NODE_W > LABEL_W) ? NODE_W : LABEL_W;
  localparam int SUM_W = $clog2(NODES * (2 ** W_W - 1) + 1);
  localparam int NRESP = 2 ** Y_W;
  localparam int NSYM = 2 ** X_W;
  localparam int WMAX = 2 ** W_W - 1;
  localparam int DONE_LIMIT = NODES + 4;
  localparam int LAST_X2 = ((NODES - 3) / NSYM) * NSYM + 2;  // tree_chain's last node with x = 2

  tb_clk_rst_if #(.WATCHDOG_CYC(3_000_000)) cr ();

  ctl_val_if #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W)
  ) ctl ();

  val_bank_if #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W)
  ) bank ();

  validator #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W)
  ) dut (
      .clk  (cr.clk),
      .rst_n(cr.rst_n),
      .ctl  (ctl.validator),
      .bank (bank.validator)
  );

  // ---------------------------------------------------------------- two-bank model
  // Stored bits per bank. A parity bit is the XOR of its item as written; *_flip marks an item
  // whose stored bits no longer match it (an upset), so its parity check fails.
  bit t_used[2][NODES];
  int t_sym[2][NODES];
  bit t_sync[2][NODES];
  bit t_hflip[2][NODES];
  int t_kind[2][NODES][NRESP];
  int t_value[2][NODES][NRESP];
  bit t_bflip[2][NODES][NRESP];
  int t_weight[2][NSYM];
  bit t_wflip[2][NSYM];
  int t_yalpha[2];
  bit t_aflip[2];
  int cur;  // the bank the tree functions below write
  logic pointer;  // the active pointer shown on val_bank_if

  // Branch slots of unused nodes are not reset: they read as noise that changes every cycle
  // (parity included), so a validator that depends on them gives a wrong or unstable answer.
  logic [NRESP-1:0][1:0] noise_kind;
  logic [NRESP-1:0][VAL_W-1:0] noise_value;
  logic [NRESP-1:0] noise_par;

  function automatic logic par_of(input int value, input int width);
    logic result = 1'b0;
    for (int i = 0; i < width; i++) result ^= 1'((value >> i) & 1);
    return result;
  endfunction

  // What the bank's read port returns for (bank, node).
  typedef struct packed {
    logic used;
    logic sync;
    logic [X_W-1:0] sym;
    logic hdr_par;
    logic [NRESP-1:0][1:0] kind;
    logic [NRESP-1:0][VAL_W-1:0] value;
    logic [NRESP-1:0] br_par;
    logic [NSYM-1:0][W_W-1:0] weight;
    logic [NSYM-1:0] weight_par;
    logic [NRESP-1:0] yalpha;
    logic yalpha_par;
  } port_t;

  function automatic port_t port_read(input int bk, input int node);
    port_t port;
    port.used = t_used[bk][node];
    port.sync = t_sync[bk][node];
    port.sym = X_W'(t_sym[bk][node]);
    port.hdr_par = par_of({t_used[bk][node], t_sync[bk][node], X_W'(t_sym[bk][node])}, X_W + 2) ^
        t_hflip[bk][node];
    for (int r = 0; r < NRESP; r++) begin
      if (t_used[bk][node]) begin
        port.kind[r] = 2'(t_kind[bk][node][r]);
        port.value[r] = VAL_W'(t_value[bk][node][r]);
        port.br_par[r] = par_of((t_kind[bk][node][r] << VAL_W) | t_value[bk][node][r], VAL_W + 2) ^
            t_bflip[bk][node][r];
      end else begin
        port.kind[r]   = noise_kind[r];
        port.value[r]  = noise_value[r];
        port.br_par[r] = noise_par[r];
      end
    end
    for (int s = 0; s < NSYM; s++) begin
      port.weight[s] = W_W'(t_weight[bk][s]);
      port.weight_par[s] = par_of(t_weight[bk][s], W_W) ^ t_wflip[bk][s];
    end
    port.yalpha = NRESP'(t_yalpha[bk]);
    port.yalpha_par = par_of(t_yalpha[bk], NRESP) ^ t_aflip[bk];
    return port;
  endfunction

  always_comb begin
    port_t port;
    port = port_read(int'(bank.rd_bank), int'(bank.rd_node));
    bank.rd_used = port.used;
    bank.rd_sync = port.sync;
    bank.rd_sym = port.sym;
    bank.rd_hdr_par = port.hdr_par;
    bank.rd_kind = port.kind;
    bank.rd_value = port.value;
    bank.rd_br_par = port.br_par;
    bank.rd_weight = port.weight;
    bank.rd_weight_par = port.weight_par;
    bank.rd_yalpha = port.yalpha;
    bank.rd_yalpha_par = port.yalpha_par;
  end
  assign bank.active_bank = pointer;

  // ---------------------------------------------------------------- reference validator
  typedef struct {
    bit pass;
    int reason;
    int node;
    int weight;
  } result_t;

  function automatic result_t ref_validate(input int bk, input int budget);
    result_t res;
    int heaviest_below[NODES];
    res = '{pass: 1'b0, reason: int'(VF_NONE), node: 0, weight: 0};
    // In the start cycle: every symbol weight and the alphabet.
    for (int s = 0; s < NSYM; s++) if (t_wflip[bk][s]) res.reason = int'(VF_TABLE_PARITY);
    if (t_aflip[bk]) res.reason = int'(VF_TABLE_PARITY);
    if (res.reason != int'(VF_NONE)) return res;
    for (int n = NODES - 1; n >= 0; n--) begin
      int branches;
      int heaviest;
      bit slot_bad = 1'b0;
      heaviest_below[n] = 0;
      // PARITY first: every header, and every slot of a used node (sync nodes included).
      if (t_used[bk][n]) for (int r = 0; r < NRESP; r++) slot_bad |= t_bflip[bk][n][r];
      if (t_hflip[bk][n] || slot_bad) begin
        res.reason = int'(VF_PARITY);
        res.node   = n;
        return res;
      end
      if (!t_used[bk][n]) continue;
      if (t_weight[bk][t_sym[bk][n]] == 0) begin
        res.reason = int'(VF_BAD_SYMBOL);
        res.node   = n;
        return res;
      end
      branches = t_sync[bk][n] ? 1 : NRESP;
      heaviest = 0;
      for (int r = 0; r < branches; r++) begin
        int child = t_value[bk][n][r];
        if (t_kind[bk][n][r] != int'(KIND_CHILD)) continue;
        if (child <= n || !t_used[bk][child]) begin
          res.reason = int'(VF_BAD_CHILD);
          res.node   = n;
          return res;
        end
        if (heaviest_below[child] > heaviest) heaviest = heaviest_below[child];
      end
      heaviest_below[n] = t_weight[bk][t_sym[bk][n]] + heaviest;
    end
    if (!t_used[bk][0]) begin
      res.reason = int'(VF_NO_ROOT);
      return res;
    end
    if (heaviest_below[0] > budget) begin
      res.reason = int'(VF_OVER_BUDGET);
      res.weight = heaviest_below[0];
      return res;
    end
    res.pass   = 1'b1;
    res.weight = heaviest_below[0];
    return res;
  endfunction

  // ---------------------------------------------------------------- tree construction (bank cur)
  // An unused node's header is all-zero with parity 0 (reset, CLEAR).
  function automatic void unuse(input int index);
    t_used[cur][index]  = 1'b0;
    t_sym[cur][index]   = 0;
    t_sync[cur][index]  = 1'b0;
    t_hflip[cur][index] = 1'b0;
  endfunction

  function automatic void tree_clear();
    for (int n = 0; n < NODES; n++) begin
      unuse(n);
      for (int r = 0; r < NRESP; r++) begin
        t_kind[cur][n][r]  = int'(KIND_NONE);
        t_value[cur][n][r] = 0;
        t_bflip[cur][n][r] = 1'b0;
      end
    end
    for (int s = 0; s < NSYM; s++) begin
      t_weight[cur][s] = 0;
      t_wflip[cur][s]  = 1'b0;
    end
    t_yalpha[cur] = $urandom_range(0, 2 ** NRESP - 1);
    t_aflip[cur]  = 1'b0;
  endfunction

  // WR_NODE: used, symbol, sync; every slot NONE, value 0.
  function automatic void node(input int index, input int sym, input bit sync = 1'b0);
    t_used[cur][index]  = 1'b1;
    t_sym[cur][index]   = sym;
    t_sync[cur][index]  = sync;
    t_hflip[cur][index] = 1'b0;
    for (int r = 0; r < NRESP; r++) begin
      t_kind[cur][index][r]  = int'(KIND_NONE);
      t_value[cur][index][r] = 0;
      t_bflip[cur][index][r] = 1'b0;
    end
  endfunction

  // WR_BRANCH: NONE stores value 0.
  function automatic void branch(input int index, input int resp, input logic [1:0] kind,
                                 input int value);
    t_kind[cur][index][resp]  = int'(kind);
    t_value[cur][index][resp] = (kind == KIND_NONE) ? 0 : value;
    t_bflip[cur][index][resp] = 1'b0;
  endfunction

  // Single-bit upsets: a data bit (which = 0..width-1) or the parity bit (which = -1).
  function automatic void upset_header(input int bk, input int index, input int which);
    case (which)
      -1: ;
      0: t_used[bk][index] ^= 1'b1;
      1: t_sync[bk][index] ^= 1'b1;
      default: t_sym[bk][index] ^= 1 << (which - 2);
    endcase
    t_hflip[bk][index] ^= 1'b1;
  endfunction

  function automatic void upset_slot(input int bk, input int index, input int resp,
                                     input int which);
    if (which >= VAL_W) t_kind[bk][index][resp] ^= 1 << (which - VAL_W);
    else if (which >= 0) t_value[bk][index][resp] ^= 1 << which;
    t_bflip[bk][index][resp] ^= 1'b1;
  endfunction

  function automatic void upset_weight(input int bk, input int sym, input int which);
    if (which >= 0) t_weight[bk][sym] ^= 1 << which;
    t_wflip[bk][sym] ^= 1'b1;
  endfunction

  function automatic void upset_yalpha(input int bk, input int which);
    if (which >= 0) t_yalpha[bk] ^= 1 << which;
    t_aflip[bk] ^= 1'b1;
  endfunction

  // The customer's example tree: node 0 (x=1) -> node 3 (sync, x=0) -> leaf 1; node 0 y=1 ->
  // leaf 5. Heaviest path 2 + 1 = 3.
  function automatic void tree_example();
    tree_clear();
    t_weight[cur][0] = 1;
    t_weight[cur][1] = 2;
    t_weight[cur][2] = 3;
    node(0, 1);
    branch(0, 0, KIND_CHILD, 3);
    branch(0, 1, KIND_LEAF, 5);
    node(3, 0, 1'b1);
    branch(3, 0, KIND_LEAF, 1);
  endfunction

  // A chain 0 -> 1 -> ... -> NODES-1 -> leaf, every symbol of weight WMAX: the heaviest
  // possible path, NODES * WMAX.
  function automatic void tree_chain();
    tree_clear();
    for (int s = 0; s < NSYM; s++) t_weight[cur][s] = WMAX;
    for (int n = 0; n < NODES; n++) begin
      node(n, n % NSYM, n % 5 == 2);
      if (n < NODES - 1) branch(n, 0, KIND_CHILD, n + 1);
      else branch(n, 0, KIND_LEAF, 7);
      if (n % 5 != 2 && n < NODES - 2) branch(n, 1, KIND_LEAF, n % 32);
    end
  endfunction

  // A random valid tree: children above their parents, every symbol used has a weight;
  // some used nodes are unreachable from the root (they are still checked).
  function automatic void tree_random(input bit dense = 1'b0);
    int good_syms[$];
    tree_clear();
    for (int s = 0; s < NSYM; s++) begin
      t_weight[cur][s] = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, WMAX);
      if (t_weight[cur][s] != 0) good_syms.push_back(s);
    end
    if (good_syms.size() == 0) begin
      t_weight[cur][1] = $urandom_range(1, WMAX);
      good_syms.push_back(1);
    end
    t_used[cur][0] = 1'b1;
    // Dense trees use every node and mostly the next one or two as children, so a node's
    // children are checked in the cycles just before it.
    for (int n = 1; n < NODES; n++) if (dense || $urandom_range(0, 9) == 0) t_used[cur][n] = 1'b1;
    for (int n = 0; n < NODES; n++) begin
      if (!t_used[cur][n]) continue;
      node(n, good_syms[$urandom_range(0, good_syms.size()-1)], $urandom_range(0, 4) == 0);
      for (int r = 0; r < NRESP; r++) begin
        int choice = $urandom_range(0, 9);
        if (choice < 5 && n < NODES - 1) begin
          int reach = dense ? 2 : 6;
          int child = $urandom_range(n + 1, (n + reach < NODES - 1) ? n + reach : NODES - 1);
          t_used[cur][child] = 1'b1;
          branch(n, r, KIND_CHILD, child);
        end else if (choice < 8) branch(n, r, KIND_LEAF, $urandom_range(0, 2 ** LABEL_W - 1));
        else branch(n, r, KIND_NONE, $urandom_range(0, NODES - 1));
      end
      // Branches past 0 of a sync node are ignored: make some of them bad on purpose.
      if (t_sync[cur][n] && $urandom_range(0, 1))
        branch(n, $urandom_range(1, NRESP - 1), KIND_CHILD, $urandom_range(0, n));
    end
  endfunction

  // Plants one random fault of the given kind (BAD_SYMBOL, BAD_CHILD, NO_ROOT) in the tree.
  function automatic void plant_fault(input int kind);
    int victim;
    int tries = 0;
    do begin
      victim = $urandom_range(0, NODES - 1);
      tries++;
    end while (!t_used[cur][victim] && tries < 200);
    if (!t_used[cur][victim]) victim = 0;
    case (kind)
      1: begin
        int zero_sym = -1;
        for (int s = 0; s < NSYM; s++) if (t_weight[cur][s] == 0) zero_sym = s;
        if (zero_sym < 0) begin
          zero_sym = $urandom_range(0, NSYM - 1);
          t_weight[cur][zero_sym] = 0;
        end else if (t_used[cur][victim]) t_sym[cur][victim] = zero_sym;
        if (!t_used[cur][victim]) node(victim, zero_sym);
      end
      2: begin
        int resp = t_sync[cur][victim] ? 0 : $urandom_range(0, NRESP - 1);
        int how = pick(2);
        int target;
        if (how == 0) target = victim;
        else if (how == 1) target = $urandom_range(0, victim);
        else begin
          target = victim;
          for (int c = NODES - 1; c > victim; c--) if (!t_used[cur][c]) target = c;
        end
        if (!t_used[cur][victim]) node(victim, 0);
        branch(victim, resp, KIND_CHILD, target);
      end
      default: unuse(0);
    endcase
  endfunction

  // One random single-bit upset anywhere in bank bk; returns nothing, the reference sees it.
  function automatic void plant_upset(input int bk);
    case (pick(
        5
    ))
      0: upset_header(bk, $urandom_range(0, NODES - 1), $urandom_range(-1, X_W + 1));
      1, 2: begin
        int victim = $urandom_range(0, NODES - 1);
        for (int tries = 0; tries < 64 && !t_used[bk][victim]; tries++)
        victim = $urandom_range(0, NODES - 1);
        if (t_used[bk][victim])
          upset_slot(bk, victim, $urandom_range(0, NRESP - 1), $urandom_range(-1, VAL_W + 1));
        else upset_header(bk, victim, -1);
      end
      3: upset_weight(bk, $urandom_range(0, NSYM - 1), $urandom_range(-1, W_W - 1));
      4: upset_yalpha(bk, $urandom_range(-1, NRESP - 1));
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------- clock and monitor
  int start_cycle;
  bit pass_open;
  result_t expected;
  int exp_bank;
  bit exp_recheck;
  int passes;
  int pass_count;
  int fail_result_count;
  int max_latency;
  int read_count;
  string name;
  int reason_seen[7];

  // READ: the request of the previous cycle and the bank contents it must return.
  bit rd_open;
  port_t rd_expect;
  int rd_resp_q;
  int rd_sym_q;
  int rd_bank_q;
  int rd_node_q;

  // A uniform draw from 0..highest.
  function automatic int pick(input int highest);
    return $urandom_range(0, highest);
  endfunction

  function automatic void check_read();
    port_t want = rd_expect;
    string where = $sformatf(
        "READ bank %0d node %0d y %0d x %0d", rd_bank_q, rd_node_q, rd_resp_q, rd_sym_q
    );
    read_count++;
    void'(check_eq(
        {
          ctl.rd_used, ctl.rd_sync, ctl.rd_node_sym
        },
        {
          want.used, want.sync, want.sym
        },
        {
          where, ": header {used, sync, x}"
        }
    ));
    void'(check_eq(
        ctl.rd_hdr_perr,
        ^{want.used, want.sync, want.sym, want.hdr_par},
        {
          where, ": header parity error"
        }
    ));
    void'(check_eq(
        {
          ctl.rd_kind, ctl.rd_value
        },
        {
          want.kind[rd_resp_q], want.value[rd_resp_q]
        },
        {
          where, ": branch {kind, value}"
        }
    ));
    void'(check_eq(
        ctl.rd_br_perr,
        ^{want.kind[rd_resp_q], want.value[rd_resp_q], want.br_par[rd_resp_q]},
        {
          where, ": branch parity error"
        }
    ));
    void'(check_eq(ctl.rd_weight, want.weight[rd_sym_q], {where, ": weight"}));
    void'(check_eq(
        ctl.rd_weight_perr,
        ^{want.weight[rd_sym_q], want.weight_par[rd_sym_q]},
        {
          where, ": weight parity error"
        }
    ));
    void'(check_eq(ctl.rd_yalpha, want.yalpha, {where, ": alphabet"}));
    void'(check_eq(
        ctl.rd_yalpha_perr, ^{want.yalpha, want.yalpha_par}, {where, ": alphabet parity error"}
    ));
  endfunction

  always @(posedge cr.clk) begin
    if (!cr.rst_n) begin
      pass_open = 1'b0;
      rd_open   = 1'b0;
    end else if (tb_unit_pkg::cycle_now > 1) begin
      void'(check_known({ctl.done, bank.set_valid, ctl.rd_ack}, "done, set_valid, rd_ack"));
      void'(check_eq(bank.set_valid, ctl.done, "set_valid against done"));
      void'(check_eq(ctl.rd_ack, rd_open, "rd_ack in the cycle after rd_req, and only then"));
      if (ctl.rd_ack && rd_open) check_read();
      rd_open = 1'b0;
      // The read port addresses the latched bank for the whole pass, and the bank to check
      // already in the start cycle (TABLE_PARITY).
      if (pass_open && !ctl.done)
        void'(check_eq(bank.rd_bank, exp_bank != 0, "rd_bank during the pass"));
      if (ctl.start)
        void'(check_eq(
            bank.rd_bank, ctl.start_active ? pointer : !pointer, "rd_bank in the start cycle"
        ));
      if (ctl.done) begin
        if (!check(pass_open, "done without a start"));
        else begin
          int latency;
          latency = tb_unit_pkg::cycle_now - start_cycle;
          if (latency > max_latency) max_latency = latency;
          void'(check(
              latency >= 1 && latency <= DONE_LIMIT,
              $sformatf(
                  "done %0d cycles after start, limit %0d", latency, DONE_LIMIT)
          ));
          void'(check_eq(
              {
                ctl.pass, ctl.reason, NODE_W'(ctl.node), SUM_W'(ctl.weight)
              },
              {
                expected.pass != 0,
                4'(expected.reason),
                NODE_W'(expected.node),
                SUM_W'(expected.weight)
              },
              "result {pass, reason, node, weight}"
          ));
          void'(check_eq(
              {ctl.bank, ctl.recheck}, {exp_bank != 0, exp_recheck}, {"done {bank, recheck}"}
          ));
          void'(check_eq(
              {
                bank.set_bank, bank.set_pass
              },
              {
                exp_bank != 0, ctl.pass
              },
              {
                "set_valid's {set_bank, set_pass}"
              }
          ));
          passes++;
          if (expected.pass) pass_count++;
          else fail_result_count++;
          reason_seen[expected.reason]++;
        end
        pass_open = 1'b0;
      end else if (pass_open && tb_unit_pkg::cycle_now - start_cycle > DONE_LIMIT) begin
        error($sformatf("no done within %0d cycles of start", DONE_LIMIT));
        pass_open = 1'b0;
      end
      if (ctl.start) begin
        if (pass_open) error("bench error: start during a pass");
        // The bank operand is resolved from the pointer in the start cycle.
        exp_bank = ctl.start_active ? int'(pointer) : 1 - int'(pointer);
        exp_recheck = ctl.start_active;
        expected = ref_validate(exp_bank, int'(ctl.budget));
        start_cycle = tb_unit_pkg::cycle_now;
        pass_open = 1'b1;
      end
      if (ctl.rd_req) begin
        if (pass_open && !ctl.start) error("bench error: READ request during a pass");
        rd_open   = 1'b1;
        rd_bank_q = int'(ctl.rd_bank);
        rd_node_q = int'(ctl.rd_node);
        rd_resp_q = int'(ctl.rd_resp);
        rd_sym_q  = int'(ctl.rd_sym);
        rd_expect = port_read(rd_bank_q, rd_node_q);
      end
    end
  end

  // ---------------------------------------------------------------- drivers (falling edge)
  task automatic next_cycle();
    cr.wait_cycles(1);
    ctl.start = 1'b0;
    ctl.start_active = 1'($urandom);
    ctl.rd_req = 1'b0;
    ctl.rd_bank = 1'($urandom);
    ctl.rd_node = NODE_W'($urandom);
    ctl.rd_resp = Y_W'($urandom);
    ctl.rd_sym = X_W'($urandom);
    noise_kind = (2 * NRESP)'($urandom);
    noise_value = (VAL_W * NRESP)'($urandom);
    noise_par = NRESP'($urandom);
  endtask

  // One VALIDATE pass with the given budget on the shadow bank (active = 0) or the active bank
  // (active = 1); returns after done (and gap idle cycles). flip_at > 0 moves the pointer in
  // that cycle of the pass, which must not change the bank being checked.
  task automatic validate(input int budget, input int gap = 0, input bit active = 1'b0,
                          input int flip_at = 0);
    int waited = 0;
    next_cycle();
    ctl.start = 1'b1;
    ctl.start_active = active;
    ctl.budget = SUM_W'(budget);
    do begin
      next_cycle();
      waited++;
      if (waited == flip_at) pointer = ~pointer;
      if (waited > DONE_LIMIT + 4) fatal_error("validator hangs");
    end while (pass_open);
    repeat (gap) next_cycle();
    ctl.budget = SUM_W'($urandom);
  endtask

  // Validates the bank cur holds: it is made the shadow (or with active the active) bank.
  task automatic validate_cur(input int budget, input int gap = 0, input bit active = 1'b0);
    pointer = active ? 1'(cur) : 1'(1 - cur);
    validate(budget, gap, active);
  endtask

  // The directed expectation, written by hand from the specification, against the reference.
  task automatic expect_result(input bit pass, input logic [3:0] reason, input int node,
                               input int weight);
    if (expected.pass != pass || expected.reason != int'(reason) || expected.node != node ||
        expected.weight != weight)
      fatal_error($sformatf("bench reference disagrees with the directed expectation: %p", expected
                  ));
  endtask

  // One READ request; the monitor checks the answer in the next cycle.
  task automatic read_req(input int bk, input int node, input int resp, input int sym);
    next_cycle();
    ctl.rd_req  = 1'b1;
    ctl.rd_bank = 1'(bk);
    ctl.rd_node = NODE_W'(node);
    ctl.rd_resp = Y_W'(resp);
    ctl.rd_sym  = X_W'(sym);
  endtask

  // ---------------------------------------------------------------- tests
  task automatic t_checks();
    // pass: the customer's example
    tree_example();
    validate_cur(40);
    expect_result(1, VF_NONE, 0, 3);
    // BAD_SYMBOL at the root and at the last node
    tree_example();
    t_weight[cur][1] = 0;
    validate_cur(40);
    expect_result(0, VF_BAD_SYMBOL, 0, 0);
    tree_example();
    node(NODES - 1, 3);
    branch(NODES - 1, 0, KIND_LEAF, 0);
    validate_cur(40);
    expect_result(0, VF_BAD_SYMBOL, NODES - 1, 0);
    // BAD_CHILD: unused child, child equal to the parent, child below the parent
    tree_example();
    branch(0, 2, KIND_CHILD, 9);
    validate_cur(40);
    expect_result(0, VF_BAD_CHILD, 0, 0);
    tree_example();
    node(5, 2);
    branch(5, 3, KIND_CHILD, 5);
    validate_cur(40);
    expect_result(0, VF_BAD_CHILD, 5, 0);
    tree_example();
    node(6, 2);
    branch(6, 1, KIND_CHILD, 3);
    validate_cur(40);
    expect_result(0, VF_BAD_CHILD, 6, 0);
    tree_example();
    branch(3, 0, KIND_CHILD, 0);
    validate_cur(40);
    expect_result(0, VF_BAD_CHILD, 3, 0);
    // At a sync node only branch 0 counts: bad branches 1..3 pass, and do not add weight.
    tree_example();
    node(10, 2);
    branch(10, 0, KIND_LEAF, 3);
    branch(3, 1, KIND_CHILD, 2);
    branch(3, 2, KIND_CHILD, 30);
    branch(3, 3, KIND_CHILD, 10);
    validate_cur(40);
    expect_result(1, VF_NONE, 0, 3);
    branch(3, 0, KIND_CHILD, 2);
    validate_cur(40);
    expect_result(0, VF_BAD_CHILD, 3, 0);
    // NO_ROOT: empty bank, and a bank whose node 0 is unused
    tree_clear();
    validate_cur(40);
    expect_result(0, VF_NO_ROOT, 0, 0);
    tree_example();
    unuse(0);
    validate_cur(40);
    expect_result(0, VF_NO_ROOT, 0, 0);
    // A LEAF branch value is not a node index: any value passes.
    tree_example();
    branch(0, 3, KIND_LEAF, 0);
    branch(0, 2, KIND_LEAF, 31);
    validate_cur(3);
    expect_result(1, VF_NONE, 0, 3);
  endtask

  task automatic t_budget();
    // Several paths, the heaviest reported: 0(w2) -> 4(w3) -> 9(w3) -> leaf = 8,
    // 0 -> 3(sync, w1) -> leaf = 3, 0 -> 12 (w1) -> leaf = 3.
    tree_example();
    node(4, 2);
    branch(0, 2, KIND_CHILD, 4);
    branch(4, 1, KIND_CHILD, 9);
    branch(4, 0, KIND_LEAF, 2);
    node(9, 2, 1'b1);
    branch(9, 0, KIND_NONE, 0);
    node(12, 0);
    branch(0, 3, KIND_CHILD, 12);
    validate_cur(8);
    expect_result(1, VF_NONE, 0, 8);
    validate_cur(7);
    expect_result(0, VF_OVER_BUDGET, 0, 8);
    validate_cur(0);
    expect_result(0, VF_OVER_BUDGET, 0, 8);
    validate_cur(2 ** SUM_W - 1);
    expect_result(1, VF_NONE, 0, 8);
    // The heaviest possible path, NODES * WMAX: equal to the budget passes, one above fails.
    tree_chain();
    validate_cur(NODES * WMAX);
    expect_result(1, VF_NONE, 0, NODES * WMAX);
    validate_cur(NODES * WMAX - 1);
    expect_result(0, VF_OVER_BUDGET, 0, NODES * WMAX);
    // A single-node tree.
    tree_clear();
    t_weight[cur][3] = 9;
    node(0, 3);
    branch(0, 2, KIND_LEAF, 4);
    validate_cur(9);
    expect_result(1, VF_NONE, 0, 9);
    validate_cur(8);
    expect_result(0, VF_OVER_BUDGET, 0, 9);
  endtask

  task automatic t_order();
    // Faults at two nodes: the higher index is found first.
    tree_example();
    node(5, 3);  // BAD_SYMBOL at 5 (weight of 3 is 0)
    node(20, 1);
    branch(20, 2, KIND_CHILD, 19);  // BAD_CHILD at 20
    validate_cur(40);
    expect_result(0, VF_BAD_CHILD, 20, 0);
    tree_example();
    node(5, 1);
    branch(5, 0, KIND_CHILD, 1);  // BAD_CHILD at 5
    node(20, 3);  // BAD_SYMBOL at 20
    validate_cur(40);
    expect_result(0, VF_BAD_SYMBOL, 20, 0);
    // A node fault wins over NO_ROOT and OVER_BUDGET, NO_ROOT over OVER_BUDGET.
    tree_example();
    unuse(0);
    node(2, 3);
    validate_cur(0);
    expect_result(0, VF_BAD_SYMBOL, 2, 0);
    tree_example();
    branch(3, 0, KIND_CHILD, 1);
    validate_cur(0);
    expect_result(0, VF_BAD_CHILD, 3, 0);
    tree_example();
    unuse(0);
    validate_cur(0);
    expect_result(0, VF_NO_ROOT, 0, 0);
    // An unreachable used node is checked all the same.
    tree_example();
    node(31, 1);
    branch(31, 1, KIND_CHILD, 30);
    validate_cur(40);
    expect_result(0, VF_BAD_CHILD, 31, 0);
  endtask

  task automatic t_same_node();
    // One node with both a zero-weight symbol and a bad child: the symbol check is listed first.
    tree_example();
    node(8, 3);
    branch(8, 1, KIND_CHILD, 2);
    validate_cur(40);
    expect_result(0, VF_BAD_SYMBOL, 8, 0);
  endtask

  task automatic t_timing();
    // Back-to-back passes: start in the cycle after done, and after gaps.
    for (int i = 0; i < 20; i++) begin
      tree_random();
      if (i % 3 == 1) plant_fault($urandom_range(1, 3));
      validate_cur($urandom_range(0, 2 ** SUM_W - 1), i % 4, i % 2);
    end
  endtask

  task automatic t_reset();
    for (int i = 0; i < 30; i++) begin
      int at;
      tree_random();
      if (i % 3 == 0) plant_upset(cur);
      pointer = 1'(1 - cur);
      next_cycle();
      ctl.start = 1'b1;
      ctl.start_active = 1'b0;
      ctl.budget = SUM_W'($urandom_range(0, 200));
      at = $urandom_range(0, NODES + 3);
      repeat (at) next_cycle();
      // Reset during a pass, or during a READ.
      if (!pass_open) read_req(cur, $urandom_range(0, NODES - 1), $urandom, $urandom);
      cr.rst_n = 1'b0;
      repeat ($urandom_range(1, 3)) next_cycle();
      cr.rst_n = 1'b1;
      // After reset no done and no rd_ack may follow until the next start or request.
      repeat (NODES + 6) begin
        next_cycle();
        void'(check(!ctl.done && !ctl.rd_ack, "done or rd_ack after reset without a request"));
      end
      tree_random();
      if (i % 2) plant_fault($urandom_range(1, 3));
      if (i % 4 == 3) plant_upset(cur);
      validate_cur($urandom_range(0, 2 ** SUM_W - 1));
      read_req(cur, $urandom_range(0, NODES - 1), $urandom, $urandom);
    end
  endtask

  // The bank operand: the shadow or the active bank from the pointer in the start cycle, both
  // pointer values; the pointer moving during the pass does not move the check.
  task automatic t_bank_operand();
    // Bank A: the example (pass, weight 3); bank B: a chain (pass, weight NODES * WMAX).
    cur = 0;
    tree_example();
    cur = 1;
    tree_chain();
    for (int i = 0; i < 16; i++) begin
      bit   active;
      logic checked;
      active  = i[0];
      pointer = i[1];
      checked = active ? pointer : !pointer;
      validate(NODES * WMAX, i % 3, active, (i >= 8) ? $urandom_range(1, NODES) : 0);
      // The bank checked: the active one with active = 1, else the other one.
      if (checked == 1'b0) expect_result(1, VF_NONE, 0, 3);
      else expect_result(1, VF_NONE, 0, NODES * WMAX);
    end
    // A fault in one bank only: found only when that bank is checked.
    cur = 1;
    t_weight[1][2] = 0;  // BAD_SYMBOL at the chain's highest node with x = 2
    pointer = 1'b0;
    validate(NODES * WMAX, 0, 1'b0);
    expect_result(0, VF_BAD_SYMBOL, LAST_X2, 0);
    validate(NODES * WMAX, 0, 1'b1);
    expect_result(1, VF_NONE, 0, 3);
    pointer = 1'b1;
    validate(NODES * WMAX, 0, 1'b1);
    expect_result(0, VF_BAD_SYMBOL, LAST_X2, 0);
    validate(NODES * WMAX, 0, 1'b0, 5);
    expect_result(1, VF_NONE, 0, 3);
  endtask

  // TABLE_PARITY in the start cycle: any symbol weight (used or not) or the alphabet, a data
  // bit or the parity bit; it wins over every node fault.
  task automatic t_table_parity();
    for (int s = 0; s < NSYM; s++)
      for (int which = -1; which < W_W; which++) begin
        tree_example();
        upset_weight(cur, s, which);
        validate_cur(40, 0, which % 2 == 0);
        expect_result(0, VF_TABLE_PARITY, 0, 0);
      end
    for (int which = -1; which < NRESP; which++) begin
      tree_example();
      upset_yalpha(cur, which);
      validate_cur(40, which % 2 == 0);
      expect_result(0, VF_TABLE_PARITY, 0, 0);
    end
    // Together with node faults and a node parity fault, and on an empty bank.
    tree_example();
    node(NODES - 1, 3);
    upset_header(cur, NODES - 1, 0);
    upset_weight(cur, 3, 1);
    validate_cur(0);
    expect_result(0, VF_TABLE_PARITY, 0, 0);
    tree_clear();
    upset_yalpha(cur, -1);
    validate_cur(0, 0, 1'b1);
    expect_result(0, VF_TABLE_PARITY, 0, 0);
    // The other bank's tables do not matter.
    tree_example();
    cur = 1 - cur;
    tree_example();
    upset_weight(cur, 0, 2);
    cur = 1 - cur;
    validate_cur(40);
    expect_result(1, VF_NONE, 0, 3);
    cur = 1 - cur;
    validate_cur(40);
    expect_result(0, VF_TABLE_PARITY, 0, 0);
  endtask

  // PARITY in pass order: headers of unused nodes too, every slot of a used node (sync nodes
  // included, and slots the pass would not otherwise read), before BAD_SYMBOL and BAD_CHILD of
  // the same node; slots of unused nodes are not checked.
  typedef struct {
    string what;
    int node;  // where the upset is planted
    int slot;  // -1: the header
    int which;  // bit of the item, -1 its parity bit
    int exp_reason;
    int exp_node;
  } parity_case_t;

  parity_case_t parity_cases[$] = '{
      '{"used header, used bit", 0, -1, 0, VF_PARITY, 0},
      '{"used header, sync bit", 3, -1, 1, VF_PARITY, 3},
      '{"used header, symbol bit 0", 3, -1, 2, VF_PARITY, 3},
      '{"used header, symbol bit 1", 0, -1, 3, VF_PARITY, 0},
      '{"used header, parity bit", 3, -1, -1, VF_PARITY, 3},
      '{"unused header, used bit", 17, -1, 0, VF_PARITY, 17},
      '{"unused header, sync bit", NODES - 1, -1, 1, VF_PARITY, NODES - 1},
      '{"unused header, symbol bit", 1, -1, 2, VF_PARITY, 1},
      '{"unused header, parity bit", 2, -1, -1, VF_PARITY, 2},
      '{"slot of a used node, kind bit", 0, 2, VAL_W, VF_PARITY, 0},
      '{"slot of a used node, value bit", 0, 1, 0, VF_PARITY, 0},
      '{"slot of a used node, parity bit", 0, 3, -1, VF_PARITY, 0},
      '{"slot 3 of a sync node", 3, 3, 4, VF_PARITY, 3},
      '{"slot 0 of a sync node", 3, 0, VAL_W + 1, VF_PARITY, 3},
      '{"slot of an unused node: not checked", 20, 1, 0, VF_NONE, 0}
  };

  task automatic t_parity();
    foreach (parity_cases[i]) begin
      parity_case_t parity_row = parity_cases[i];
      tree_example();
      if (parity_row.slot < 0) upset_header(cur, parity_row.node, parity_row.which);
      else upset_slot(cur, parity_row.node, parity_row.slot, parity_row.which);
      validate_cur(40, 0, i % 2);
      if (parity_row.exp_reason == int'(VF_NONE)) expect_result(1, VF_NONE, 0, 3);
      else expect_result(0, 4'(parity_row.exp_reason), parity_row.exp_node, 0);
    end
    // Before BAD_SYMBOL and BAD_CHILD of the same node, after the faults of higher nodes.
    tree_example();
    node(8, 3);  // BAD_SYMBOL at 8
    branch(8, 1, KIND_CHILD, 2);  // and BAD_CHILD
    upset_slot(cur, 8, 2, 0);
    validate_cur(40);
    expect_result(0, VF_PARITY, 8, 0);
    tree_example();
    node(8, 1);
    branch(8, 1, KIND_CHILD, 2);  // BAD_CHILD at 8
    upset_header(cur, 8, -1);
    validate_cur(40);
    expect_result(0, VF_PARITY, 8, 0);
    tree_example();
    node(20, 3);  // BAD_SYMBOL at 20, found before the parity fault at 8
    upset_header(cur, 8, 2);
    validate_cur(40);
    expect_result(0, VF_BAD_SYMBOL, 20, 0);
    tree_example();
    node(5, 3);  // BAD_SYMBOL at 5, found after the parity fault of unused node 9
    upset_header(cur, 9, 0);
    validate_cur(40);
    expect_result(0, VF_PARITY, 9, 0);
    // PARITY wins over NO_ROOT and OVER_BUDGET.
    tree_example();
    unuse(0);
    upset_header(cur, 0, 1);
    validate_cur(0);
    expect_result(0, VF_PARITY, 0, 0);
    tree_example();
    upset_slot(cur, 3, 1, 2);
    validate_cur(0, 0, 1'b1);
    expect_result(0, VF_PARITY, 3, 0);
    // Two upsets in one item cancel: parity cannot see them (only one bit per item is certain).
    tree_example();
    upset_slot(cur, 0, 1, 0);
    upset_slot(cur, 0, 1, 1);
    validate_cur(40);
    void'(check(expected.reason != int'(VF_PARITY), "bench: a double upset is not visible"));
    // Every node and every slot once, in a full tree.
    for (int n = 0; n < NODES; n++) begin
      tree_random(1'b1);
      if ($urandom_range(0, 1)) upset_header(cur, n, $urandom_range(-1, X_W + 1));
      else if (t_used[cur][n])
        upset_slot(cur, n, $urandom_range(0, NRESP - 1), $urandom_range(-1, VAL_W + 1));
      else upset_header(cur, n, -1);
      validate_cur(2 ** SUM_W - 1, 0, n % 2);
      void'(check(
          expected.reason == int'(VF_PARITY) || expected.reason == int'(VF_BAD_SYMBOL) ||
                  expected.reason == int'(VF_BAD_CHILD),
          "bench: full-tree parity case"
      ));
    end
  endtask

  // READ service: every item of both banks, with upsets, in idle cycles between passes; the
  // answer is registered: the bank changing in the answer cycle does not change it.
  task automatic t_read();
    cur = 0;
    tree_random(1'b1);
    cur = 1;
    tree_random();
    for (int i = 0; i < 6; i++) begin
      plant_upset(0);
      plant_upset(1);
    end
    for (int bk = 0; bk < 2; bk++)
      for (int n = 0; n < NODES; n++) read_req(bk, n, n % NRESP, n % NSYM);
    for (int i = 0; i < 300; i++) begin
      read_req($urandom_range(0, 1), $urandom_range(0, NODES - 1), $urandom, $urandom);
      if (i % 7 == 0) begin
        // Back to back requests: one per cycle.
        read_req($urandom_range(0, 1), $urandom_range(0, NODES - 1), $urandom, $urandom);
        read_req($urandom_range(0, 1), $urandom_range(0, NODES - 1), $urandom, $urandom);
      end
      if (i % 5 == 1) begin
        // The stored bits change in the answer cycle (an upset): the answer holds the value
        // read in the request cycle.
        next_cycle();
        plant_upset($urandom_range(0, 1));
      end
      if (i % 3 == 0) next_cycle();
      pointer = 1'($urandom);
      if (i % 50 == 10) begin
        // A pass between READs, and a READ in the cycle right after done.
        validate($urandom_range(0, 2 ** SUM_W - 1), 0, 1'($urandom));
        read_req($urandom_range(0, 1), $urandom_range(0, NODES - 1), $urandom, $urandom);
        cr.wait_cycles(1);
        #1;
        void'(check(ctl.rd_ack, "rd_ack after a READ right after done"));
      end
    end
    next_cycle();
    void'(check(read_count >= 2 * NODES + 300, $sformatf("only %0d READs answered", read_count)));
  endtask

  task automatic t_random(input int trials);
    for (int i = 0; i < trials; i++) begin
      result_t probe;
      int budget;
      int fault_kind;
      int budget_kind;
      bit active = 1'($urandom);
      cur = $urandom_range(0, 1);
      tree_random(i % 3 == 2);
      // In a dense tree an unused node is named by the node just below it, whose check falls
      // in the cycle right after the unused node was passed.
      if (i % 3 == 2 && $urandom_range(0, 1)) unuse($urandom_range(1, NODES - 1));
      fault_kind = pick(5);
      case (fault_kind)
        0: plant_fault(1);
        1: plant_fault(2);
        2: if ($urandom_range(0, 3) == 0) plant_fault(3);
        default: ;
      endcase
      if ($urandom_range(0, 5) == 0) plant_fault($urandom_range(1, 2));
      if ($urandom_range(0, 7) == 0) plant_upset(cur);
      if ($urandom_range(0, 7) == 0) plant_upset(1 - cur);
      // Budget around the heaviest path, so both sides of OVER_BUDGET are hit.
      probe = ref_validate(cur, 2 ** SUM_W - 1);
      budget_kind = pick(3);
      case (budget_kind)
        0: budget = probe.weight;
        1: budget = (probe.weight > 0) ? probe.weight - 1 : 0;
        2: budget = $urandom_range(0, 2 ** SUM_W - 1);
        default: budget = probe.weight + $urandom_range(0, 5);
      endcase
      if (budget > 2 ** SUM_W - 1) budget = 2 ** SUM_W - 1;
      validate_cur(budget, $urandom_range(0, 2), active);
      if ($urandom_range(0, 3) == 0)
        read_req($urandom_range(0, 1), $urandom_range(0, NODES - 1), $urandom, $urandom);
    end
  endtask

  initial begin
    int trials;
    passes = 0;
    max_latency = 0;
    pass_open = 1'b0;
    rd_open = 1'b0;
    pointer = 1'b0;
    ctl.start = 1'b0;
    ctl.start_active = 1'b0;
    ctl.rd_req = 1'b0;
    ctl.budget = '0;
    for (int b = 0; b < 2; b++) begin
      cur = b;
      tree_clear();
    end
    cur = 1;
    if (!$value$plusargs("test=%s", name)) name = "random";
    if (!$value$plusargs("trials=%d", trials)) trials = 2000;
    test_start(name);
    cr.rst_n = 1'b0;
    repeat (3) next_cycle();
    cr.rst_n = 1'b1;
    // Reset state: no done and no rd_ack without a request.
    repeat (NODES + 4) begin
      next_cycle();
      void'(check(!ctl.done && !ctl.rd_ack, "done or rd_ack after reset without a request"));
    end
    case (name)
      "checks": t_checks();
      "budget": t_budget();
      "order": t_order();
      "same_node": t_same_node();
      "timing": t_timing();
      "reset": t_reset();
      "bank_operand": t_bank_operand();
      "table_parity": t_table_parity();
      "parity": t_parity();
      "read": t_read();
      "random": t_random(trials);
      default: fatal_error($sformatf("unknown test %s", name));
    endcase
    repeat (NODES + 4) next_cycle();
    if (passes == 0 && read_count == 0) fatal_error("no pass and no READ checked");
    $display(
        "validator %s: %0d passes checked (%0d pass, %0d fail), done at most %0d cycles, %0d READs",
        name, passes, pass_count, fail_result_count, max_latency, read_count);
    $display(
        "  expected reasons: none %0d, BAD_SYMBOL %0d, BAD_CHILD %0d, NO_ROOT %0d, OVER_BUDGET %0d, PARITY %0d, TABLE_PARITY %0d",
        reason_seen[0], reason_seen[1], reason_seen[2], reason_seen[3], reason_seen[4],
        reason_seen[5], reason_seen[6]);
    test_finish(passes + read_count);
  end
endmodule

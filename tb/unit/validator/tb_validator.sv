// tb_validator: unit bench of the validator. A shadow-bank model drives val_bank_if, a driver
// sends start with a budget on ctl_val_if, and every result is checked against a reference
// validator written from doc/spec.rst ("validator").
module tb_validator;
  import twig_seq_pkg::*;

  localparam int X_W = 2;
  localparam int Y_W = 2;
  localparam int NODES = 32;
  localparam int W_W = 4;
  localparam int LABEL_W = 5;
  localparam int NODE_W = $clog2(NODES);
  localparam int VAL_W = (NODE_W > LABEL_W) ? NODE_W : LABEL_W;
  localparam int SUM_W = $clog2(NODES * (2 ** W_W - 1) + 1);
  localparam int NRESP = 2 ** Y_W;
  localparam int NSYM = 2 ** X_W;
  localparam int WMAX = 2 ** W_W - 1;
  localparam int DONE_LIMIT = NODES + 2;
  localparam int WATCHDOG_CYC = 3_000_000;

  logic clk;
  logic rst_n;

  ctl_val_if #(
      .NODES(NODES),
      .W_W  (W_W)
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
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl.validator),
      .bank (bank.validator)
  );

  // ---------------------------------------------------------------- shadow-bank model
  bit t_used[NODES];
  int t_sym[NODES];
  bit t_sync[NODES];
  int t_kind[NODES][NRESP];
  int t_value[NODES][NRESP];
  int t_weight[NSYM];

  // Payload that tree_bank leaves undefined (unused nodes, values of NONE branches) is fresh
  // noise every cycle, so a validator that depends on it gives a wrong or unstable answer.
  logic [X_W-1:0] noise_sym;
  logic noise_sync;
  logic [NRESP-1:0][1:0] noise_kind;
  logic [NRESP-1:0][VAL_W-1:0] noise_value;

  always_comb begin
    int node;
    node = int'(bank.rd_node);
    bank.rd_used = t_used[node];
    for (int s = 0; s < NSYM; s++) bank.rd_weight[s] = W_W'(t_weight[s]);
    if (t_used[node]) begin
      bank.rd_sym  = X_W'(t_sym[node]);
      bank.rd_sync = t_sync[node];
      for (int r = 0; r < NRESP; r++) begin
        bank.rd_kind[r] = 2'(t_kind[node][r]);
        bank.rd_value[r] = (t_kind[node][r] == int'(KIND_NONE)) ? noise_value[r] :
            VAL_W'(t_value[node][r]);
      end
    end else begin
      bank.rd_sym   = noise_sym;
      bank.rd_sync  = noise_sync;
      bank.rd_kind  = noise_kind;
      bank.rd_value = noise_value;
    end
  end

  // ---------------------------------------------------------------- reference validator
  typedef struct {
    bit pass;
    int reason;
    int node;
    int weight;
  } result_t;

  function automatic result_t ref_validate(input int budget);
    result_t res;
    int heaviest_below[NODES];
    res = '{pass: 1'b0, reason: int'(VF_NONE), node: 0, weight: 0};
    for (int n = NODES - 1; n >= 0; n--) begin
      int branches;
      int heaviest;
      heaviest_below[n] = 0;
      if (!t_used[n]) continue;
      if (t_weight[t_sym[n]] == 0) begin
        res.reason = int'(VF_BAD_SYMBOL);
        res.node   = n;
        return res;
      end
      branches = t_sync[n] ? 1 : NRESP;
      heaviest = 0;
      for (int r = 0; r < branches; r++) begin
        if (t_kind[n][r] != int'(KIND_CHILD)) continue;
        if (t_value[n][r] <= n || !t_used[t_value[n][r]]) begin
          res.reason = int'(VF_BAD_CHILD);
          res.node   = n;
          return res;
        end
        if (heaviest_below[t_value[n][r]] > heaviest) heaviest = heaviest_below[t_value[n][r]];
      end
      heaviest_below[n] = t_weight[t_sym[n]] + heaviest;
    end
    if (!t_used[0]) begin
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

  // ---------------------------------------------------------------- tree construction
  function automatic void tree_clear();
    for (int n = 0; n < NODES; n++) begin
      t_used[n] = 1'b0;
      t_sym[n]  = 0;
      t_sync[n] = 1'b0;
      for (int r = 0; r < NRESP; r++) begin
        t_kind[n][r]  = int'(KIND_NONE);
        t_value[n][r] = 0;
      end
    end
    for (int s = 0; s < NSYM; s++) t_weight[s] = 0;
  endfunction

  function automatic void node(input int index, input int sym, input bit sync = 1'b0);
    t_used[index] = 1'b1;
    t_sym[index]  = sym;
    t_sync[index] = sync;
    for (int r = 0; r < NRESP; r++) t_kind[index][r] = int'(KIND_NONE);
  endfunction

  function automatic void branch(input int index, input int resp, input logic [1:0] kind,
                                 input int value);
    t_kind[index][resp]  = int'(kind);
    t_value[index][resp] = value;
  endfunction

  // The customer's example tree: node 0 (x=1) -> node 3 (sync, x=0) -> leaf 1; node 0 y=1 ->
  // leaf 5. Heaviest path 2 + 1 = 3.
  function automatic void tree_example();
    tree_clear();
    t_weight[0] = 1;
    t_weight[1] = 2;
    t_weight[2] = 3;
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
    for (int s = 0; s < NSYM; s++) t_weight[s] = WMAX;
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
      t_weight[s] = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, WMAX);
      if (t_weight[s] != 0) good_syms.push_back(s);
    end
    if (good_syms.size() == 0) begin
      t_weight[1] = $urandom_range(1, WMAX);
      good_syms.push_back(1);
    end
    t_used[0] = 1'b1;
    // Dense trees use every node and mostly the next one or two as children, so a node's
    // children are checked in the cycles just before it.
    for (int n = 1; n < NODES; n++) if (dense || $urandom_range(0, 9) == 0) t_used[n] = 1'b1;
    for (int n = 0; n < NODES; n++) begin
      if (!t_used[n]) continue;
      node(n, good_syms[$urandom_range(0, good_syms.size()-1)], $urandom_range(0, 4) == 0);
      for (int r = 0; r < NRESP; r++) begin
        int choice = $urandom_range(0, 9);
        if (choice < 5 && n < NODES - 1) begin
          int reach = dense ? 2 : 6;
          int child = $urandom_range(n + 1, (n + reach < NODES - 1) ? n + reach : NODES - 1);
          t_used[child] = 1'b1;
          branch(n, r, KIND_CHILD, child);
        end else if (choice < 8) branch(n, r, KIND_LEAF, $urandom_range(0, 2 ** LABEL_W - 1));
        else branch(n, r, KIND_NONE, $urandom_range(0, NODES - 1));
      end
      // Branches past 0 of a sync node are ignored: make some of them bad on purpose.
      if (t_sync[n] && $urandom_range(0, 1))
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
    end while (!t_used[victim] && tries < 200);
    if (!t_used[victim]) victim = 0;
    case (kind)
      1: begin
        int zero_sym = -1;
        for (int s = 0; s < NSYM; s++) if (t_weight[s] == 0) zero_sym = s;
        if (zero_sym < 0) begin
          zero_sym = $urandom_range(0, NSYM - 1);
          t_weight[zero_sym] = 0;
        end else t_sym[victim] = zero_sym;
        if (!t_used[victim]) node(victim, zero_sym);
      end
      2: begin
        int resp = t_sync[victim] ? 0 : $urandom_range(0, NRESP - 1);
        int how = pick(2);
        int target;
        if (how == 0) target = victim;
        else if (how == 1) target = $urandom_range(0, victim);
        else begin
          target = victim;
          for (int c = NODES - 1; c > victim; c--) if (!t_used[c]) target = c;
        end
        if (!t_used[victim]) node(victim, 0);
        branch(victim, resp, KIND_CHILD, target);
      end
      default: t_used[0] = 1'b0;
    endcase
  endfunction

  // ---------------------------------------------------------------- clock and monitor
  int cycle;
  int fail_count;
  int start_cycle;
  bit pass_open;
  result_t expected;
  int passes;
  int pass_count;
  int fail_result_count;
  int max_latency;
  string test_name;
  int reason_seen[5];

  // A uniform draw from 0..highest.
  function automatic int pick(input int highest);
    return $urandom_range(0, highest);
  endfunction

  function automatic void fail(input string msg);
    $error("[%0d] %s", cycle, msg);
    fail_count++;
    if (fail_count >= 10) $fatal(1, "too many failures");
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYC) $fatal(1, "watchdog: %0d cycles", cycle);
    if (!rst_n) begin
      pass_open = 1'b0;
    end else if (cycle > 1) begin
      if ($isunknown(ctl.done) || $isunknown(bank.set_valid))
        fail("done or set_valid unknown after reset");
      if (bank.set_valid !== ctl.done)
        fail($sformatf("set_valid %b differs from done %b", bank.set_valid, ctl.done));
      if (ctl.done) begin
        if (!pass_open) fail("done without a start");
        else begin
          int latency;
          latency = cycle - start_cycle;
          if (latency > max_latency) max_latency = latency;
          if (latency < 1 || latency > DONE_LIMIT)
            fail($sformatf("done %0d cycles after start, limit %0d", latency, DONE_LIMIT));
          if (ctl.pass !== expected.pass || int'(ctl.reason) != expected.reason ||
              int'(ctl.node) != expected.node || int'(ctl.weight) != expected.weight)
            fail($sformatf(
                 "result pass %b reason %0d node %0d weight %0d, expected %b %0d %0d %0d",
                 ctl.pass,
                 ctl.reason,
                 ctl.node,
                 ctl.weight,
                 expected.pass,
                 expected.reason,
                 expected.node,
                 expected.weight
                 ));
          if (bank.set_pass !== ctl.pass) fail("set_pass differs from pass at done");
          passes++;
          if (expected.pass) pass_count++;
          else fail_result_count++;
          reason_seen[expected.reason]++;
        end
        pass_open = 1'b0;
      end else if (pass_open && cycle - start_cycle > DONE_LIMIT) begin
        fail($sformatf("no done within %0d cycles of start", DONE_LIMIT));
        pass_open = 1'b0;
      end
      if (ctl.start) begin
        if (pass_open) fail("bench error: start during a pass");
        expected = ref_validate(int'(ctl.budget));
        start_cycle = cycle;
        pass_open = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- drivers (falling edge)
  task automatic next_cycle();
    @(negedge clk);
    ctl.start   = 1'b0;
    noise_sym   = X_W'($urandom);
    noise_sync  = 1'($urandom);
    noise_kind  = (2 * NRESP)'($urandom);
    noise_value = (VAL_W * NRESP)'($urandom);
  endtask

  // One VALIDATE pass with the given budget; returns after done (and gap idle cycles).
  task automatic validate(input int budget, input int gap = 0);
    int waited = 0;
    next_cycle();
    ctl.start  = 1'b1;
    ctl.budget = SUM_W'(budget);
    do begin
      next_cycle();
      waited++;
      if (waited > DONE_LIMIT + 4) $fatal(1, "validator hangs");
    end while (pass_open);
    repeat (gap) next_cycle();
    ctl.budget = SUM_W'($urandom);
  endtask

  task automatic expect_result(input bit pass, input logic [3:0] reason, input int node,
                               input int weight);
    if (expected.pass != pass || expected.reason != int'(reason) || expected.node != node ||
        expected.weight != weight)
      $fatal(1, "bench reference disagrees with the directed expectation: %p", expected);
  endtask

  // ---------------------------------------------------------------- tests
  task automatic t_checks();
    // pass: the customer's example
    tree_example();
    validate(40);
    expect_result(1, VF_NONE, 0, 3);
    // BAD_SYMBOL at the root and at the last node
    tree_example();
    t_weight[1] = 0;
    validate(40);
    expect_result(0, VF_BAD_SYMBOL, 0, 0);
    tree_example();
    node(NODES - 1, 3);
    branch(NODES - 1, 0, KIND_LEAF, 0);
    validate(40);
    expect_result(0, VF_BAD_SYMBOL, NODES - 1, 0);
    // BAD_CHILD: unused child, child equal to the parent, child below the parent
    tree_example();
    branch(0, 2, KIND_CHILD, 9);
    validate(40);
    expect_result(0, VF_BAD_CHILD, 0, 0);
    tree_example();
    node(5, 2);
    branch(5, 3, KIND_CHILD, 5);
    validate(40);
    expect_result(0, VF_BAD_CHILD, 5, 0);
    tree_example();
    node(6, 2);
    branch(6, 1, KIND_CHILD, 3);
    validate(40);
    expect_result(0, VF_BAD_CHILD, 6, 0);
    tree_example();
    branch(3, 0, KIND_CHILD, 0);
    validate(40);
    expect_result(0, VF_BAD_CHILD, 3, 0);
    // At a sync node only branch 0 counts: bad branches 1..3 pass, and do not add weight.
    tree_example();
    node(10, 2);
    branch(10, 0, KIND_LEAF, 3);
    branch(3, 1, KIND_CHILD, 2);
    branch(3, 2, KIND_CHILD, 30);
    branch(3, 3, KIND_CHILD, 10);
    validate(40);
    expect_result(1, VF_NONE, 0, 3);
    branch(3, 0, KIND_CHILD, 2);
    validate(40);
    expect_result(0, VF_BAD_CHILD, 3, 0);
    // NO_ROOT: empty bank, and a bank whose node 0 is unused
    tree_clear();
    validate(40);
    expect_result(0, VF_NO_ROOT, 0, 0);
    tree_example();
    t_used[0] = 1'b0;
    validate(40);
    expect_result(0, VF_NO_ROOT, 0, 0);
    // A LEAF branch value is not a node index: any value passes.
    tree_example();
    branch(0, 3, KIND_LEAF, 0);
    branch(0, 2, KIND_LEAF, 31);
    validate(3);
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
    validate(8);
    expect_result(1, VF_NONE, 0, 8);
    validate(7);
    expect_result(0, VF_OVER_BUDGET, 0, 8);
    validate(0);
    expect_result(0, VF_OVER_BUDGET, 0, 8);
    validate(2 ** SUM_W - 1);
    expect_result(1, VF_NONE, 0, 8);
    // The heaviest possible path, NODES * WMAX: equal to the budget passes, one above fails.
    tree_chain();
    validate(NODES * WMAX);
    expect_result(1, VF_NONE, 0, NODES * WMAX);
    validate(NODES * WMAX - 1);
    expect_result(0, VF_OVER_BUDGET, 0, NODES * WMAX);
    // A single-node tree.
    tree_clear();
    t_weight[3] = 9;
    node(0, 3);
    branch(0, 2, KIND_LEAF, 4);
    validate(9);
    expect_result(1, VF_NONE, 0, 9);
    validate(8);
    expect_result(0, VF_OVER_BUDGET, 0, 9);
  endtask

  task automatic t_order();
    // Faults at two nodes: the higher index is found first.
    tree_example();
    node(5, 3);  // BAD_SYMBOL at 5 (weight of 3 is 0)
    node(20, 1);
    branch(20, 2, KIND_CHILD, 19);  // BAD_CHILD at 20
    validate(40);
    expect_result(0, VF_BAD_CHILD, 20, 0);
    tree_example();
    node(5, 1);
    branch(5, 0, KIND_CHILD, 1);  // BAD_CHILD at 5
    node(20, 3);  // BAD_SYMBOL at 20
    validate(40);
    expect_result(0, VF_BAD_SYMBOL, 20, 0);
    // A node fault wins over NO_ROOT and OVER_BUDGET, NO_ROOT over OVER_BUDGET.
    tree_example();
    t_used[0] = 1'b0;
    node(2, 3);
    validate(0);
    expect_result(0, VF_BAD_SYMBOL, 2, 0);
    tree_example();
    branch(3, 0, KIND_CHILD, 1);
    validate(0);
    expect_result(0, VF_BAD_CHILD, 3, 0);
    tree_example();
    t_used[0] = 1'b0;
    validate(0);
    expect_result(0, VF_NO_ROOT, 0, 0);
    // An unreachable used node is checked all the same.
    tree_example();
    node(31, 1);
    branch(31, 1, KIND_CHILD, 30);
    validate(40);
    expect_result(0, VF_BAD_CHILD, 31, 0);
  endtask

  task automatic t_same_node();
    // One node with both a zero-weight symbol and a bad child: the symbol check is listed first.
    tree_example();
    node(8, 3);
    branch(8, 1, KIND_CHILD, 2);
    validate(40);
    expect_result(0, VF_BAD_SYMBOL, 8, 0);
  endtask

  task automatic t_timing();
    // Back-to-back passes: start in the cycle after done, and after gaps.
    for (int i = 0; i < 20; i++) begin
      tree_random();
      if (i % 3 == 1) plant_fault($urandom_range(1, 3));
      validate($urandom_range(0, 2 ** SUM_W - 1), i % 4);
    end
  endtask

  task automatic t_reset();
    for (int i = 0; i < 30; i++) begin
      int at;
      tree_random();
      next_cycle();
      ctl.start = 1'b1;
      ctl.budget = SUM_W'($urandom_range(0, 200));
      at = $urandom_range(0, NODES + 3);
      repeat (at) next_cycle();
      rst_n = 1'b0;
      repeat ($urandom_range(1, 3)) next_cycle();
      rst_n = 1'b1;
      // After reset no done may follow until the next start.
      repeat (NODES + 6) begin
        next_cycle();
        if (ctl.done) fail("done after reset without a start");
      end
      tree_random();
      if (i % 2) plant_fault($urandom_range(1, 3));
      validate($urandom_range(0, 2 ** SUM_W - 1));
    end
  endtask

  task automatic t_random(input int trials);
    for (int i = 0; i < trials; i++) begin
      result_t probe;
      int budget;
      int fault_kind;
      int budget_kind;
      tree_random(i % 3 == 2);
      // In a dense tree an unused node is named by the node just below it, whose check falls
      // in the cycle right after the unused node was passed.
      if (i % 3 == 2 && $urandom_range(0, 1)) t_used[$urandom_range(1, NODES-1)] = 1'b0;
      fault_kind = pick(5);
      case (fault_kind)
        0: plant_fault(1);
        1: plant_fault(2);
        2: if ($urandom_range(0, 3) == 0) plant_fault(3);
        default: ;
      endcase
      if ($urandom_range(0, 5) == 0) plant_fault($urandom_range(1, 2));
      // Budget around the heaviest path, so both sides of OVER_BUDGET are hit.
      probe = ref_validate(2 ** SUM_W - 1);
      budget_kind = pick(3);
      case (budget_kind)
        0: budget = probe.weight;
        1: budget = (probe.weight > 0) ? probe.weight - 1 : 0;
        2: budget = $urandom_range(0, 2 ** SUM_W - 1);
        default: budget = probe.weight + $urandom_range(0, 5);
      endcase
      if (budget > 2 ** SUM_W - 1) budget = 2 ** SUM_W - 1;
      validate(budget, $urandom_range(0, 2));
    end
  endtask

  initial begin
    int trials;
    fail_count = 0;
    cycle = 0;
    passes = 0;
    max_latency = 0;
    pass_open = 1'b0;
    rst_n = 1'b0;
    ctl.start = 1'b0;
    ctl.budget = '0;
    tree_clear();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("trials=%d", trials)) trials = 2000;
    repeat (3) next_cycle();
    rst_n = 1'b1;
    // Reset state: no done without a start.
    repeat (NODES + 4) begin
      next_cycle();
      if (ctl.done) fail("done after reset without a start");
    end
    case (test_name)
      "checks": t_checks();
      "budget": t_budget();
      "order": t_order();
      "same_node": t_same_node();
      "timing": t_timing();
      "reset": t_reset();
      "random": t_random(trials);
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    repeat (NODES + 4) next_cycle();
    if (passes == 0) $fatal(1, "no pass checked");
    if (fail_count != 0) $fatal(1, "%0d checks failed", fail_count);
    $display("validator %s: %0d passes checked (%0d pass, %0d fail), done at most %0d cycles",
             test_name, passes, pass_count, fail_result_count, max_latency);
    $display(
        "  expected reasons: none %0d, BAD_SYMBOL %0d, BAD_CHILD %0d, NO_ROOT %0d, OVER_BUDGET %0d",
        reason_seen[0], reason_seen[1], reason_seen[2], reason_seen[3], reason_seen[4]);
    $display("TEST PASSED %s", test_name);
    $finish;
  end
endmodule

// tb_tree_bank: unit bench of tree_bank. Drives the ctl_bank_if write port, swaps and set_valid,
// sweeps the walker and validator read ports and checks every cycle against a reference model
// of the two banks written from doc/spec.rst ("Storage", "tree_bank").
module tb_tree_bank;
  import twig_seq_pkg::*;

  localparam int X_W = 2;
  localparam int Y_W = 2;
  localparam int NODES = 32;
  localparam int W_W = 4;
  localparam int LABEL_W = 5;
  localparam int NODE_W = $clog2(NODES);
  localparam int VAL_W = (NODE_W > LABEL_W) ? NODE_W : LABEL_W;
  localparam int NRESP = 2 ** Y_W;
  localparam int NSYM = 2 ** X_W;
  localparam int WATCHDOG_CYC = 2_000_000;

  logic clk;
  logic rst_n;

  ctl_bank_if #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W)
  ) ctl ();

  walk_bank_if #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W)
  ) walk ();

  val_bank_if #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W)
  ) val ();

  tree_bank #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .LABEL_W(LABEL_W)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl.bank),
      .walk (walk.bank),
      .val  (val.bank)
  );

  // ---------------------------------------------------------------- reference model
  // Payload that the specification leaves undefined (an unused node, the value of a NONE
  // branch) is tracked as unknown and not compared.
  bit m_used[2][NODES];
  int m_sym[2][NODES];
  bit m_sync[2][NODES];
  int m_kind[2][NODES][NRESP];
  int m_value[2][NODES][NRESP];
  bit m_value_known[2][NODES][NRESP];
  int m_weight[2][NSYM];
  int m_yalpha[2];
  bit m_validated[2];
  int m_active;
  bit m_known;  // false until the first reset: the flops start random

  int cycle;
  int swap_count;
  int write_count;
  int refused_count;
  int check_count;
  int fail_count;
  string test_name;

  function automatic void fail(input string msg);
    $error("[%0d] %s", cycle, msg);
    fail_count++;
    if (fail_count >= 10) $fatal(1, "too many failures");
  endfunction

  function automatic void model_clear(input int bank);
    for (int n = 0; n < NODES; n++) m_used[bank][n] = 1'b0;
    for (int s = 0; s < NSYM; s++) m_weight[bank][s] = 0;
    m_yalpha[bank] = 0;
    m_validated[bank] = 1'b0;
  endfunction

  function automatic void model_reset();
    model_clear(0);
    model_clear(1);
    m_active = 0;
    m_known  = 1'b1;
  endfunction

  // Applies one write strobe as the specification defines it; a write naming the active bank
  // changes nothing.
  function automatic void model_write();
    int bank = int'(ctl.wr_bank);
    if (bank == m_active) begin
      refused_count++;
      return;
    end
    write_count++;
    m_validated[bank] = 1'b0;
    case (ctl.wr_op)
      WROP_CLEAR: model_clear(bank);
      WROP_WEIGHT: m_weight[bank][ctl.wr_sym] = int'(ctl.wr_weight);
      WROP_YALPHA: m_yalpha[bank] = int'(ctl.wr_yalpha);
      WROP_NODE: begin
        m_used[bank][ctl.wr_node] = 1'b1;
        m_sym[bank][ctl.wr_node]  = int'(ctl.wr_sym);
        m_sync[bank][ctl.wr_node] = ctl.wr_sync;
        for (int r = 0; r < NRESP; r++) begin
          m_kind[bank][ctl.wr_node][r] = int'(KIND_NONE);
          m_value_known[bank][ctl.wr_node][r] = 1'b0;
        end
      end
      WROP_BRANCH: begin
        m_kind[bank][ctl.wr_node][ctl.wr_resp] = int'(ctl.wr_kind);
        m_value[bank][ctl.wr_node][ctl.wr_resp] = int'(ctl.wr_value);
        m_value_known[bank][ctl.wr_node][ctl.wr_resp] = 1'b1;
      end
      default: fail($sformatf("bench drove an undefined wr_op %0d", ctl.wr_op));
    endcase
  endfunction

  // Compares one read port (node entry and weights) with the model of the given bank.
  function automatic void check_port(
      input string port, input int bank, input int node, input logic used,
      input logic [X_W-1:0] sym, input logic sync, input logic [NRESP-1:0][1:0] kind,
      input logic [NRESP-1:0][VAL_W-1:0] value, input logic [NSYM-1:0][W_W-1:0] weight);
    check_count++;
    if (used !== m_used[bank][node])
      fail($sformatf(
           "%s bank %0d node %0d: used %b, expected %b", port, bank, node, used, m_used[bank][node]
           ));
    for (int s = 0; s < NSYM; s++)
    if (int'(weight[s]) != m_weight[bank][s] || $isunknown(weight[s]))
      fail($sformatf(
           "%s bank %0d: weight[%0d] %0d, expected %0d", port, bank, s, weight[s], m_weight[bank][s]
           ));
    if (!m_used[bank][node]) return;
    if (int'(sym) != m_sym[bank][node] || sync !== m_sync[bank][node])
      fail($sformatf(
           "%s bank %0d node %0d: sym %0d sync %b, expected %0d %b",
           port,
           bank,
           node,
           sym,
           sync,
           m_sym[bank][node],
           m_sync[bank][node]
           ));
    for (int r = 0; r < NRESP; r++) begin
      if (int'(kind[r]) != m_kind[bank][node][r] || $isunknown(kind[r]))
        fail($sformatf(
             "%s bank %0d node %0d branch %0d: kind %0d, expected %0d",
             port,
             bank,
             node,
             r,
             kind[r],
             m_kind[bank][node][r]
             ));
      else if (m_kind[bank][node][r] != int'(KIND_NONE) && m_value_known[bank][node][r] &&
               int'(value[r]) != m_value[bank][node][r])
        fail($sformatf(
             "%s bank %0d node %0d branch %0d: value %0d, expected %0d",
             port,
             bank,
             node,
             r,
             value[r],
             m_value[bank][node][r]
             ));
    end
  endfunction

  // ---------------------------------------------------------------- clock, checks, model update
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYC) $fatal(1, "watchdog: %0d cycles", cycle);
    if (rst_n && m_known) begin
      // Outputs of the cycle that ends at this edge.
      if (int'(ctl.active_bank) != m_active || int'(walk.active_bank) != m_active)
        fail($sformatf(
             "active_bank ctl %b walk %b, expected %0d", ctl.active_bank, walk.active_bank, m_active
             ));
      if (ctl.validated[0] !== m_validated[0] || ctl.validated[1] !== m_validated[1])
        fail($sformatf("validated %b, expected %b%b", ctl.validated, m_validated[1], m_validated[0]
             ));
      if (walk.swap_pending !== ctl.swap_req)
        fail($sformatf("swap_pending %b, swap_req %b", walk.swap_pending, ctl.swap_req));
      if (ctl.swap_ack !== (ctl.swap_req && walk.walker_idle))
        fail($sformatf(
             "swap_ack %b with swap_req %b walker_idle %b",
             ctl.swap_ack,
             ctl.swap_req,
             walk.walker_idle
             ));
      check_port("walker port", int'(walk.rd_bank), int'(walk.rd_node), walk.rd_used, walk.rd_sym,
                 walk.rd_sync, walk.rd_kind, walk.rd_value, walk.rd_weight);
      if (int'(walk.rd_yalpha) != m_yalpha[walk.rd_bank] || $isunknown(walk.rd_yalpha))
        fail($sformatf(
             "walker port bank %0d: yalpha %b, expected %b",
             walk.rd_bank,
             walk.rd_yalpha,
             m_yalpha[walk.rd_bank][NRESP-1:0]
             ));
      check_port("validator port", 1 - m_active, int'(val.rd_node), val.rd_used, val.rd_sym,
                 val.rd_sync, val.rd_kind, val.rd_value, val.rd_weight);
      // State changes at this edge.
      if (ctl.wr_valid) model_write();
      if (val.set_valid) m_validated[1-m_active] = val.set_pass;
      if (ctl.swap_req && walk.walker_idle) begin
        m_active = 1 - m_active;
        swap_count++;
      end
    end
    if (!rst_n) model_reset();
  end

  // ---------------------------------------------------------------- drivers (at the falling edge)
  task automatic idle_fields();
    ctl.wr_valid  = 1'b0;
    // Fields carry noise while no strobe is sent.
    ctl.wr_op     = 3'($urandom_range(0, 7));
    ctl.wr_bank   = 1'($urandom);
    ctl.wr_node   = NODE_W'($urandom);
    ctl.wr_sym    = X_W'($urandom);
    ctl.wr_sync   = 1'($urandom);
    ctl.wr_resp   = Y_W'($urandom);
    ctl.wr_kind   = 2'($urandom);
    ctl.wr_value  = VAL_W'($urandom);
    ctl.wr_weight = W_W'($urandom);
    ctl.wr_yalpha = NRESP'($urandom);
    val.set_valid = 1'b0;
    val.set_pass  = 1'($urandom);
  endtask

  task automatic next_cycle();
    @(negedge clk);
    idle_fields();
    walk.rd_bank = 1'($urandom);
    walk.rd_node = NODE_W'($urandom_range(0, NODES - 1));
    val.rd_node  = NODE_W'($urandom_range(0, NODES - 1));
  endtask

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) next_cycle();
    rst_n = 1'b1;
  endtask

  task automatic wr(input logic [2:0] op, input int bank, input int node = 0, input int sym = 0,
                    input int sync = 0, input int resp = 0, input int kind = 0, input int value = 0,
                    input int weight = 0, input int yalpha = 0);
    next_cycle();
    ctl.wr_valid  = 1'b1;
    ctl.wr_op     = op;
    ctl.wr_bank   = 1'(bank);
    ctl.wr_node   = NODE_W'(node);
    ctl.wr_sym    = X_W'(sym);
    ctl.wr_sync   = 1'(sync);
    ctl.wr_resp   = Y_W'(resp);
    ctl.wr_kind   = 2'(kind);
    ctl.wr_value  = VAL_W'(value);
    ctl.wr_weight = W_W'(weight);
    ctl.wr_yalpha = NRESP'(yalpha);
  endtask

  task automatic set_valid(input bit pass);
    next_cycle();
    val.set_valid = 1'b1;
    val.set_pass  = pass;
  endtask

  // Holds swap_req as cmd_rx does, until the edge where swap_ack is high; walker_idle is low
  // for busy_cycles first. Returns after the pointer has flipped.
  task automatic do_swap(input int busy_cycles);
    int count_at_start = swap_count;
    int waited = 0;
    next_cycle();
    ctl.swap_req = 1'b1;
    walk.walker_idle = 1'b0;
    repeat (busy_cycles) begin
      next_cycle();
      if (swap_count != count_at_start) fail("pointer flipped while walker_idle was low");
    end
    walk.walker_idle = 1'b1;
    while (swap_count == count_at_start) begin
      next_cycle();
      waited++;
      if (waited > 4) $fatal(1, "swap not taken with swap_req and walker_idle high");
    end
    if (waited != 1) fail($sformatf("swap took %0d cycles with walker_idle high", waited));
    ctl.swap_req = 1'b0;
    walk.walker_idle = 1'($urandom);
  endtask

  // Reads every node of both banks through the walker port and every node of the shadow bank
  // through the validator port, one per cycle (each read is checked at its edge).
  task automatic sweep();
    for (int b = 0; b < 2; b++)
      for (int n = 0; n < NODES; n++) begin
        next_cycle();
        walk.rd_bank = 1'(b);
        walk.rd_node = NODE_W'(n);
        val.rd_node  = NODE_W'(n);
      end
  endtask

  // Fills bank `bank` with a random tree-like content.
  task automatic fill_bank(input int bank);
    for (int s = 0; s < NSYM; s++) wr(WROP_WEIGHT, bank, .sym(s), .weight($urandom_range(0, 15)));
    wr(WROP_YALPHA, bank, .yalpha($urandom_range(0, 2 ** NRESP - 1)));
    for (int n = 0; n < NODES; n++) begin
      if ($urandom_range(0, 3) == 0) continue;
      wr(WROP_NODE, bank, .node(n), .sym($urandom), .sync($urandom_range(0, 1)));
      for (int r = 0; r < NRESP; r++)
      if ($urandom_range(0, 1))
        wr(WROP_BRANCH, bank, .node(n), .resp(r), .kind($urandom_range(0, 2)),
           .value($urandom_range(0, NODES - 1)));
    end
  endtask

  // ---------------------------------------------------------------- tests
  task automatic t_write_ops();
    int shadow = 1 - m_active;
    // SET_WEIGHT: every symbol, then overwrite one
    for (int s = 0; s < NSYM; s++) wr(WROP_WEIGHT, shadow, .sym(s), .weight(s + 5));
    wr(WROP_WEIGHT, shadow, .sym(2), .weight(15));
    wr(WROP_WEIGHT, shadow, .sym(3), .weight(0));
    // SET_YALPHA
    wr(WROP_YALPHA, shadow, .yalpha(4'b0101));
    sweep();
    wr(WROP_YALPHA, shadow, .yalpha(4'b1110));
    // WR_BRANCH on an unused node, then WR_NODE resets its branches to NONE
    wr(WROP_BRANCH, shadow, .node(7), .resp(1), .kind(KIND_LEAF), .value(19));
    wr(WROP_NODE, shadow, .node(7), .sym(3), .sync(0));
    sweep();
    // WR_BRANCH of every kind on a used node
    wr(WROP_BRANCH, shadow, .node(7), .resp(0), .kind(KIND_CHILD), .value(31));
    wr(WROP_BRANCH, shadow, .node(7), .resp(1), .kind(KIND_LEAF), .value(21));
    wr(WROP_BRANCH, shadow, .node(7), .resp(2), .kind(KIND_NONE), .value(5));
    wr(WROP_BRANCH, shadow, .node(7), .resp(3), .kind(KIND_CHILD), .value(8));
    wr(WROP_NODE, shadow, .node(0), .sym(1), .sync(1));
    wr(WROP_BRANCH, shadow, .node(0), .resp(0), .kind(KIND_CHILD), .value(7));
    wr(WROP_NODE, shadow, .node(NODES - 1), .sym(2), .sync(0));
    wr(WROP_BRANCH, shadow, .node(NODES - 1), .resp(NRESP - 1), .kind(KIND_LEAF), .value(31));
    sweep();
    // WR_NODE on a used node: new symbol and sync, branches back to NONE
    wr(WROP_NODE, shadow, .node(7), .sym(0), .sync(1));
    sweep();
    fill_bank(shadow);
    sweep();
    // CLEAR
    wr(WROP_CLEAR, shadow);
    sweep();
  endtask

  task automatic t_active_refused();
    int shadow = 1 - m_active;
    fill_bank(shadow);
    set_valid(1'b1);
    do_swap(0);  // the filled, validated bank is now active
    if (!m_validated[m_active]) fail("model: active bank not validated");
    sweep();
    // Every write op and CLEAR naming the active bank: nothing changes, flag stays set.
    wr(WROP_WEIGHT, m_active, .sym(0), .weight(9));
    wr(WROP_YALPHA, m_active, .yalpha(4'b0001));
    wr(WROP_NODE, m_active, .node(3), .sym(2), .sync(1));
    wr(WROP_NODE, m_active, .node(30), .sym(1), .sync(0));
    wr(WROP_BRANCH, m_active, .node(3), .resp(2), .kind(KIND_LEAF), .value(4));
    wr(WROP_CLEAR, m_active);
    next_cycle();
    if (!m_validated[m_active]) fail("model: refused write cleared the flag");
    if (refused_count != 6) fail($sformatf("refused count %0d", refused_count));
    sweep();
    // The shadow bank still takes writes while the active one refuses them.
    wr(WROP_NODE, 1 - m_active, .node(3), .sym(2), .sync(1));
    wr(WROP_CLEAR, m_active);
    sweep();
  endtask

  task automatic t_validated();
    int shadow = 1 - m_active;
    logic [2:0] ops[5] = '{WROP_CLEAR, WROP_WEIGHT, WROP_YALPHA, WROP_NODE, WROP_BRANCH};
    set_valid(1'b1);
    next_cycle();
    if (!m_validated[shadow]) fail("model: set_valid pass");
    set_valid(1'b0);
    set_valid(1'b1);
    set_valid(1'b1);
    // Every op clears the flag, even one that writes what is already there.
    foreach (ops[i]) begin
      set_valid(1'b1);
      next_cycle();
      wr(ops[i], shadow, .node(4), .sym(0), .weight(0), .yalpha(0), .kind(KIND_NONE));
      next_cycle();
      if (m_validated[shadow]) fail("model: write left the flag set");
    end
    // The active bank's flag is not touched by set_valid (it writes the shadow only).
    set_valid(1'b1);
    do_swap(2);
    set_valid(1'b0);
    next_cycle();
    if (!m_validated[m_active] || m_validated[1-m_active]) fail("model: flags after swap");
  endtask

  task automatic t_swap();
    int first = m_active;
    // A: one tree, validated; B: another, validated; swap twice rolls back.
    fill_bank(1 - m_active);
    set_valid(1'b1);
    do_swap(5);
    if (m_active == first) fail("model: no flip");
    fill_bank(1 - m_active);
    set_valid(1'b0);
    sweep();
    do_swap(0);  // swap of an unvalidated shadow: tree_bank does not check the flag
    sweep();
    do_swap(3);
    sweep();
    do_swap(1);
    sweep();
    if (m_active != first) fail("model: pointer after four swaps");
    // walker_idle without swap_req: nothing happens; swap_req without walker_idle: waits.
    for (int i = 0; i < 20; i++) begin
      next_cycle();
      walk.walker_idle = 1'b1;
    end
    do_swap(40);
    sweep();
  endtask

  task automatic t_reset();
    fill_bank(1 - m_active);
    set_valid(1'b1);
    do_swap(0);
    fill_bank(1 - m_active);
    set_valid(1'b1);
    sweep();
    // Reset while a write strobe and a swap request are pending.
    next_cycle();
    ctl.swap_req = 1'b1;
    walk.walker_idle = 1'b0;
    wr(WROP_NODE, 1 - m_active, .node(9), .sym(1));
    rst_n = 1'b0;
    repeat (3) next_cycle();
    rst_n = 1'b1;
    ctl.swap_req = 1'b0;
    next_cycle();
    if (m_active != 0) fail("model: pointer after reset");
    sweep();
    // Operation after reset.
    fill_bank(1);
    set_valid(1'b1);
    do_swap(0);
    sweep();
  endtask

  task automatic t_random(input int ops);
    for (int i = 0; i < ops; i++) begin
      int choice = $urandom_range(0, 99);
      int bank = ($urandom_range(0, 3) == 0) ? m_active : 1 - m_active;
      if (choice < 12)
        wr(WROP_NODE, bank, .node($urandom_range(0, NODES - 1)), .sym($urandom),
           .sync($urandom_range(0, 1)));
      else if (choice < 40)
        wr(WROP_BRANCH, bank, .node($urandom_range(0, NODES - 1)), .resp($urandom),
           .kind($urandom_range(0, 2)), .value($urandom));
      else if (choice < 48) wr(WROP_WEIGHT, bank, .sym($urandom), .weight($urandom));
      else if (choice < 53) wr(WROP_YALPHA, bank, .yalpha($urandom));
      else if (choice < 55) wr(WROP_CLEAR, bank);
      else if (choice < 63) set_valid(1'($urandom));
      else if (choice < 67) do_swap($urandom_range(0, 6));
      else if (choice < 68) begin
        do_reset($urandom_range(1, 3));
      end else begin
        next_cycle();
        walk.walker_idle = 1'($urandom);
      end
    end
    sweep();
  endtask

  initial begin
    int ops;
    fail_count = 0;
    cycle = 0;
    m_known = 1'b0;
    rst_n = 1'b0;
    ctl.swap_req = 1'b0;
    walk.walker_idle = 1'b0;
    walk.rd_bank = 1'b0;
    walk.rd_node = '0;
    val.rd_node = '0;
    idle_fields();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("ops=%d", ops)) ops = 5000;
    repeat (3) next_cycle();
    rst_n = 1'b1;
    // Reset state: pointer A, both banks empty, nothing validated.
    sweep();
    case (test_name)
      "write_ops": t_write_ops();
      "active_refused": t_active_refused();
      "validated": t_validated();
      "swap": t_swap();
      "reset": t_reset();
      "random": t_random(ops);
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    repeat (3) next_cycle();
    if (check_count < 64) $fatal(1, "too few checks (%0d)", check_count);
    if (fail_count != 0) $fatal(1, "%0d checks failed", fail_count);
    $display("tree_bank %s: %0d writes, %0d refused, %0d swaps, %0d port reads checked", test_name,
             write_count, refused_count, swap_count, check_count);
    $display("TEST PASSED %s", test_name);
    $finish;
  end
endmodule

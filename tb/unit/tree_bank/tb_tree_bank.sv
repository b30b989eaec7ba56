// tb_tree_bank: unit bench of tree_bank. Drives the write port, swaps, set_valid and bank_err,
// reads both banks through both read ports every cycle and checks stored bits, parity bits and
// flags against a reference model of the banks written from doc/spec.rst ("Storage", "tree_bank"),
// and every candidate header port against the header of the node it names on the walker's bank.
module tb_tree_bank #(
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
  localparam int NRESP = 2 ** Y_W;
  localparam int NSYM = 2 ** X_W;

  tb_clk_rst_if #(.WATCHDOG_CYC(2_000_000)) cr ();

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
      .clk  (cr.clk),
      .rst_n(cr.rst_n),
      .ctl  (ctl.bank),
      .walk (walk.bank),
      .val  (val.bank)
  );

  // ---------------------------------------------------------------- reference model
  // Stored bits and parity bits as the specification defines them. A branch slot is unknown
  // from reset or CLEAR until its node or the slot itself is written, and is not compared.
  int m_used[2][NODES];
  int m_sym[2][NODES];
  int m_sync[2][NODES];
  int m_hpar[2][NODES];
  int m_kind[2][NODES][NRESP];
  int m_value[2][NODES][NRESP];
  int m_bpar[2][NODES][NRESP];
  bit m_slot_known[2][NODES][NRESP];
  int m_weight[2][NSYM];
  int m_wpar[2][NSYM];
  int m_yalpha[2];
  int m_apar[2];
  bit m_validated[2];
  int m_active;
  bit m_known;  // false until the first reset: the flops start random

  int swap_count;
  int write_count;
  int refused_count;
  int read_count;
  int cand_read_count;
  int upset_count;
  int perr_seen;
  string name;

  function automatic int parity(input int value, input int width);
    int result = 0;
    for (int i = 0; i < width; i++) result ^= (value >> i) & 1;
    return result;
  endfunction

  function automatic int hdr_bits(input int bank, input int node);
    return (m_used[bank][node] << (X_W + 1)) | (m_sync[bank][node] << X_W) | m_sym[bank][node];
  endfunction

  function automatic int slot_bits(input int bank, input int node, input int resp);
    return (m_kind[bank][node][resp] << VAL_W) | m_value[bank][node][resp];
  endfunction

  function automatic void model_header(input int bank, input int node, input int used,
                                       input int sync, input int sym);
    m_used[bank][node] = used;
    m_sync[bank][node] = sync;
    m_sym[bank][node]  = sym;
    m_hpar[bank][node] = parity(hdr_bits(bank, node), X_W + 2);
  endfunction

  function automatic void model_slot(input int bank, input int node, input int resp, input int kind,
                                     input int value);
    m_kind[bank][node][resp] = kind;
    m_value[bank][node][resp] = (kind == int'(KIND_NONE)) ? 0 : value;
    m_bpar[bank][node][resp] = parity(slot_bits(bank, node, resp), VAL_W + 2);
    m_slot_known[bank][node][resp] = 1'b1;
  endfunction

  function automatic void model_weight(input int bank, input int sym, input int weight);
    m_weight[bank][sym] = weight;
    m_wpar[bank][sym]   = parity(weight, W_W);
  endfunction

  function automatic void model_yalpha(input int bank, input int set);
    m_yalpha[bank] = set;
    m_apar[bank]   = parity(set, NRESP);
  endfunction

  function automatic void model_clear(input int bank);
    for (int n = 0; n < NODES; n++) begin
      model_header(bank, n, 0, 0, 0);
      for (int r = 0; r < NRESP; r++) m_slot_known[bank][n][r] = 1'b0;
    end
    for (int s = 0; s < NSYM; s++) model_weight(bank, s, 0);
    model_yalpha(bank, 0);
    m_validated[bank] = 1'b0;
  endfunction

  function automatic void model_reset();
    model_clear(0);
    model_clear(1);
    m_active = 0;
    m_known  = 1'b1;
  endfunction

  // One write strobe; refused when it names the active bank or a swap is taken at this edge.
  function automatic void model_write(input bit swap_taken);
    int bank = int'(ctl.wr_bank);
    int node = int'(ctl.wr_node);
    if (bank == m_active || swap_taken) begin
      refused_count++;
      return;
    end
    write_count++;
    m_validated[bank] = 1'b0;
    case (ctl.wr_op)
      WROP_CLEAR: model_clear(bank);
      WROP_WEIGHT: model_weight(bank, int'(ctl.wr_sym), int'(ctl.wr_weight));
      WROP_YALPHA: model_yalpha(bank, int'(ctl.wr_yalpha));
      WROP_NODE: begin
        model_header(bank, node, 1, int'(ctl.wr_sync), int'(ctl.wr_sym));
        for (int r = 0; r < NRESP; r++) model_slot(bank, node, r, int'(KIND_NONE), 0);
      end
      WROP_BRANCH: model_slot(bank, node, int'(ctl.wr_resp), int'(ctl.wr_kind), int'(ctl.wr_value));
      default: error($sformatf("bench drove an undefined wr_op %0d", ctl.wr_op));
    endcase
  endfunction

  // Flag updates of one edge, "tree_bank", "Validated flags" and the same-edge table: a write
  // wins over a pass on its bank, bank_err over a pass, a pass sets only the shadow before the
  // flip, a fail clears whichever bank it names.
  function automatic void model_flags(input bit write_taken, input int write_bank);
    int set_bank = int'(val.set_bank);
    if (val.set_valid) begin
      if (!val.set_pass) m_validated[set_bank] = 1'b0;
      else if (set_bank != m_active && !(write_taken && write_bank == set_bank) &&
               !(walk.bank_err && int'(walk.rd_bank) == set_bank))
        m_validated[set_bank] = 1'b1;
    end
    if (walk.bank_err) m_validated[walk.rd_bank] = 1'b0;
  endfunction

  // One read port against the model of its bank.
  function automatic void check_port(
      input string port, input int bank, input int node, input logic used,
      input logic [X_W-1:0] sym, input logic sync, input logic hdr_par,
      input logic [NRESP-1:0][1:0] kind, input logic [NRESP-1:0][VAL_W-1:0] value,
      input logic [NRESP-1:0] br_par, input logic [NSYM-1:0][W_W-1:0] weight,
      input logic [NSYM-1:0] weight_par, input logic [NRESP-1:0] yalpha, input logic yalpha_par);
    string where = $sformatf("%s bank %0d node %0d", port, bank, node);
    read_count++;
    void'(check_eq(
        {
          used, sync, sym, hdr_par
        },
        {
          1'(m_used[bank][node]),
          1'(m_sync[bank][node]),
          X_W'(m_sym[bank][node]),
          1'(m_hpar[bank][node])
        },
        {
          where, ": header {used, sync, x, parity}"
        }
    ));
    if ((^{used, sync, sym, hdr_par}) === 1'b1) perr_seen++;
    for (int s = 0; s < NSYM; s++)
    void'(check_eq(
        {
          weight[s], weight_par[s]
        },
        {
          W_W'(m_weight[bank][s]), 1'(m_wpar[bank][s])
        },
        $sformatf(
            "%s: weight %0d {w, parity}", where, s)
    ));
    void'(check_eq(
        {
          yalpha, yalpha_par
        },
        {
          NRESP'(m_yalpha[bank]), 1'(m_apar[bank])
        },
        {
          where, ": {alphabet, parity}"
        }
    ));
    for (int r = 0; r < NRESP; r++)
    if (m_slot_known[bank][node][r])
      void'(check_eq(
          {
            kind[r], value[r], br_par[r]
          },
          {
            2'(m_kind[bank][node][r]), VAL_W'(m_value[bank][node][r]), 1'(m_bpar[bank][node][r])
          },
          $sformatf(
              "%s branch %0d {kind, value, parity}", where, r)
      ));
  endfunction

  // Candidate header port r: used, sync, symbol and header parity of the node it names, on the
  // walker's rd_bank.
  function automatic void check_cand(input int r);
    int bank = int'(walk.rd_bank);
    int node = int'(walk.cand_node[r]);
    cand_read_count++;
    void'(check_eq(
        {
          walk.cand_used[r], walk.cand_sync[r], walk.cand_sym[r], walk.cand_hdr_par[r]
        },
        {
          1'(m_used[bank][node]),
          1'(m_sync[bank][node]),
          X_W'(m_sym[bank][node]),
          1'(m_hpar[bank][node])
        },
        $sformatf(
            "candidate port %0d bank %0d node %0d: header {used, sync, x, parity}", r, bank, node)
    ));
  endfunction

  // ---------------------------------------------------------------- checks at each edge
  always @(posedge cr.clk) begin
    if (cr.rst_n && m_known) begin
      bit swap_taken;
      bit write_taken;
      swap_taken  = ctl.swap_req && walk.walker_idle;
      write_taken = ctl.wr_valid && (int'(ctl.wr_bank) != m_active) && !swap_taken;
      // Outputs of the cycle that ends at this edge.
      void'(check_eq(
          {
            ctl.active_bank, walk.active_bank, val.active_bank
          },
          {3{1'(m_active)}},
          "active_bank on ctl, walk, val"
      ));
      void'(check_eq(ctl.validated, {1'(m_validated[1]), 1'(m_validated[0])}, "validated"));
      void'(check_eq(walk.active_validated, 1'(m_validated[m_active]), "active_validated"));
      void'(check_eq(walk.swap_pending, ctl.swap_req, "swap_pending"));
      void'(check_eq(ctl.swap_ack, swap_taken, "swap_ack"));
      check_port("walker port", int'(walk.rd_bank), int'(walk.rd_node), walk.rd_used, walk.rd_sym,
                 walk.rd_sync, walk.rd_hdr_par, walk.rd_kind, walk.rd_value, walk.rd_br_par,
                 walk.rd_weight, walk.rd_weight_par, walk.rd_yalpha, walk.rd_yalpha_par);
      for (int r = 0; r < NRESP; r++) check_cand(r);
      check_port("validator port", int'(val.rd_bank), int'(val.rd_node), val.rd_used, val.rd_sym,
                 val.rd_sync, val.rd_hdr_par, val.rd_kind, val.rd_value, val.rd_br_par,
                 val.rd_weight, val.rd_weight_par, val.rd_yalpha, val.rd_yalpha_par);
      // State changes at this edge.
      if (ctl.wr_valid) model_write(swap_taken);
      model_flags(write_taken, int'(ctl.wr_bank));
      if (swap_taken) begin
        m_active = 1 - m_active;
        swap_count++;
      end
    end
    if (!cr.rst_n) model_reset();
  end

  // ---------------------------------------------------------------- drivers (falling edge)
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
    val.set_bank  = 1'($urandom);
    walk.bank_err = 1'b0;
  endtask

  // Read addresses change every cycle: every read is checked at its edge.
  task automatic next_cycle();
    cr.wait_cycles(1);
    idle_fields();
    walk.rd_bank = 1'($urandom);
    walk.rd_node = NODE_W'($urandom_range(0, NODES - 1));
    for (int r = 0; r < NRESP; r++) walk.cand_node[r] = NODE_W'($urandom_range(0, NODES - 1));
    val.rd_bank = 1'($urandom);
    val.rd_node = NODE_W'($urandom_range(0, NODES - 1));
  endtask

  task automatic do_reset(input int cycles);
    cr.wait_cycles(1);
    cr.rst_n = 1'b0;
    repeat (cycles) next_cycle();
    cr.rst_n = 1'b1;
  endtask

  // Drives one write strobe in the next cycle (fields only; no wait after it).
  task automatic drive_wr(input logic [2:0] op, input int bank, input int node = 0,
                          input int sym = 0, input int sync = 0, input int resp = 0,
                          input int kind = 0, input int value = 0, input int weight = 0,
                          input int yalpha = 0);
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

  task automatic wr(input logic [2:0] op, input int bank, input int node = 0, input int sym = 0,
                    input int sync = 0, input int resp = 0, input int kind = 0, input int value = 0,
                    input int weight = 0, input int yalpha = 0);
    next_cycle();
    drive_wr(op, bank, node, sym, sync, resp, kind, value, weight, yalpha);
  endtask

  task automatic set_valid(input bit pass, input int bank = -1);
    next_cycle();
    val.set_valid = 1'b1;
    val.set_pass  = pass;
    val.set_bank  = 1'((bank < 0) ? 1 - m_active : bank);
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
      void'(check(swap_count == count_at_start, "pointer flipped while walker_idle was low"));
    end
    walk.walker_idle = 1'b1;
    while (swap_count == count_at_start) begin
      next_cycle();
      waited++;
      if (waited > 4) fatal_error("swap not taken with swap_req and walker_idle high");
    end
    void'(check(waited == 1, $sformatf("swap took %0d cycles with walker_idle high", waited)));
    ctl.swap_req = 1'b0;
    walk.walker_idle = 1'($urandom);
  endtask

  // Reads every node of both banks through both ports, one node per cycle.
  task automatic sweep();
    for (int b = 0; b < 2; b++)
      for (int n = 0; n < NODES; n++) begin
        next_cycle();
        walk.rd_bank = 1'(b);
        walk.rd_node = NODE_W'(n);
        val.rd_bank  = 1'(1 - b);
        val.rd_node  = NODE_W'(NODES - 1 - n);
      end
  endtask

  // Fills a bank with random tree-like content.
  task automatic fill_bank(input int bank);
    for (int s = 0; s < NSYM; s++) wr(WROP_WEIGHT, bank, .sym(s), .weight($urandom_range(0, 15)));
    wr(WROP_YALPHA, bank, .yalpha($urandom_range(0, 2 ** NRESP - 1)));
    for (int n = 0; n < NODES; n++) begin
      if ($urandom_range(0, 3) == 0) continue;
      wr(WROP_NODE, bank, .node(n), .sym($urandom), .sync($urandom_range(0, 1)));
      for (int r = 0; r < NRESP; r++)
      if ($urandom_range(0, 1))
        wr(WROP_BRANCH, bank, .node(n), .resp(r), .kind($urandom_range(0, 2)), .value($urandom));
    end
  endtask

  // ---------------------------------------------------------------- single-bit upsets
  // Item kinds of the bank's storage, as the arrays are named in tree_bank.
  typedef enum int {
    UP_USED,
    UP_SYNC,
    UP_SYM,
    UP_HDR_PAR,
    UP_KIND,
    UP_VALUE,
    UP_BR_PAR,
    UP_WEIGHT,
    UP_WEIGHT_PAR,
    UP_YALPHA,
    UP_YALPHA_PAR
  } upset_t;

  // Inverts one stored bit by hierarchical deposit and mirrors it in the model. Call at a
  // falling edge; the read ports show it in the same cycle.
  function automatic void upset(input upset_t item, input int bank, input int node, input int resp,
                                input int bit_index);
    upset_count++;
    dut.u_tree_bank_chk.upset_count++;  // tells the checker this change is no write
    case (item)
      UP_USED: begin
        dut.node_used[bank][node] = ~dut.node_used[bank][node];
        m_used[bank][node] ^= 1;
      end
      UP_SYNC: begin
        dut.node_sync[bank][node] = ~dut.node_sync[bank][node];
        m_sync[bank][node] ^= 1;
      end
      UP_SYM: begin
        dut.node_sym[bank][node][bit_index] = ~dut.node_sym[bank][node][bit_index];
        m_sym[bank][node] ^= (1 << bit_index);
      end
      UP_HDR_PAR: begin
        dut.node_hdr_par[bank][node] = ~dut.node_hdr_par[bank][node];
        m_hpar[bank][node] ^= 1;
      end
      UP_KIND: begin
        dut.branch_kind[bank][node][resp][bit_index] = ~dut.branch_kind[bank][node][resp][bit_index];
        m_kind[bank][node][resp] ^= (1 << bit_index);
      end
      UP_VALUE: begin
        dut.branch_value[bank][node][resp][bit_index] =
            ~dut.branch_value[bank][node][resp][bit_index];
        m_value[bank][node][resp] ^= (1 << bit_index);
      end
      UP_BR_PAR: begin
        dut.branch_par[bank][node][resp] = ~dut.branch_par[bank][node][resp];
        m_bpar[bank][node][resp] ^= 1;
      end
      UP_WEIGHT: begin
        dut.sym_weight[bank][resp][bit_index] = ~dut.sym_weight[bank][resp][bit_index];
        m_weight[bank][resp] ^= (1 << bit_index);
      end
      UP_WEIGHT_PAR: begin
        dut.sym_weight_par[bank][resp] = ~dut.sym_weight_par[bank][resp];
        m_wpar[bank][resp] ^= 1;
      end
      UP_YALPHA: begin
        dut.yalpha[bank][bit_index] = ~dut.yalpha[bank][bit_index];
        m_yalpha[bank] ^= (1 << bit_index);
      end
      default: begin
        dut.yalpha_par[bank] = ~dut.yalpha_par[bank];
        m_apar[bank] ^= 1;
      end
    endcase
  endfunction

  // The item's bits and parity, read through one port in the current cycle, must fail parity.
  function automatic bit port_perr(input bit walker_port, input upset_t item, input int resp);
    logic bad;
    if (walker_port)
      case (item)
        UP_USED, UP_SYNC, UP_SYM, UP_HDR_PAR:
        bad = ^{walk.rd_used, walk.rd_sync, walk.rd_sym, walk.rd_hdr_par};
        UP_KIND, UP_VALUE, UP_BR_PAR:
        bad = ^{walk.rd_kind[resp], walk.rd_value[resp], walk.rd_br_par[resp]};
        UP_WEIGHT, UP_WEIGHT_PAR: bad = ^{walk.rd_weight[resp], walk.rd_weight_par[resp]};
        default: bad = ^{walk.rd_yalpha, walk.rd_yalpha_par};
      endcase
    else
      case (item)
        UP_USED, UP_SYNC, UP_SYM, UP_HDR_PAR:
        bad = ^{val.rd_used, val.rd_sync, val.rd_sym, val.rd_hdr_par};
        UP_KIND, UP_VALUE, UP_BR_PAR:
        bad = ^{val.rd_kind[resp], val.rd_value[resp], val.rd_br_par[resp]};
        UP_WEIGHT, UP_WEIGHT_PAR: bad = ^{val.rd_weight[resp], val.rd_weight_par[resp]};
        default: bad = ^{val.rd_yalpha, val.rd_yalpha_par};
      endcase
    return bad === 1'b1;
  endfunction

  function automatic int item_width(input upset_t item);
    case (item)
      UP_SYM: return X_W;
      UP_KIND: return 2;
      UP_VALUE: return VAL_W;
      UP_WEIGHT: return W_W;
      UP_YALPHA: return NRESP;
      default: return 1;
    endcase
  endfunction

  // One upset, seen as a parity error on both ports (the bank read by each), then repaired by
  // a second upset of the same bit, after which parity is good again.
  task automatic upset_and_read(input upset_t item, input int bank, input int node, input int resp,
                                input int bit_index);
    next_cycle();
    walk.rd_bank = 1'(bank);
    walk.rd_node = NODE_W'(node);
    val.rd_bank  = 1'(bank);
    val.rd_node  = NODE_W'(node);
    upset(item, bank, node, resp, bit_index);
    #1;
    void'(check(
        port_perr(
            1'b1, item, resp
        ),
        $sformatf(
            "upset %s bank %0d node %0d idx %0d bit %0d: no parity error on the walker port",
            item.name(),
            bank,
            node,
            resp,
            bit_index)
    ));
    void'(check(
        port_perr(
            1'b0, item, resp
        ),
        $sformatf(
            "upset %s bank %0d node %0d idx %0d bit %0d: no parity error on the validator port",
            item.name(),
            bank,
            node,
            resp,
            bit_index)
    ));
    next_cycle();  // the stored, flipped bits are compared with the model at this edge
    walk.rd_bank = 1'(bank);
    walk.rd_node = NODE_W'(node);
    val.rd_bank  = 1'(bank);
    val.rd_node  = NODE_W'(node);
    upset(item, bank, node, resp, bit_index);
    #1;
    void'(check(
        !port_perr(
            1'b1, item, resp
        ) && !port_perr(
            1'b0, item, resp
        ),
        $sformatf(
            "upset %s bank %0d node %0d: parity still bad after the bit was restored",
            item.name(),
            bank,
            node)
    ));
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
    void'(check(m_validated[m_active], "model: active bank not validated"));
    sweep();
    // Every write op and CLEAR naming the active bank: nothing changes, flag stays set.
    wr(WROP_WEIGHT, m_active, .sym(0), .weight(9));
    wr(WROP_YALPHA, m_active, .yalpha(4'b0001));
    wr(WROP_NODE, m_active, .node(3), .sym(2), .sync(1));
    wr(WROP_NODE, m_active, .node(30), .sym(1), .sync(0));
    wr(WROP_BRANCH, m_active, .node(3), .resp(2), .kind(KIND_LEAF), .value(4));
    wr(WROP_CLEAR, m_active);
    next_cycle();
    void'(check(m_validated[m_active], "model: refused write cleared the flag"));
    void'(check(refused_count == 6, $sformatf("refused count %0d", refused_count)));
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
    void'(check(m_validated[shadow], "model: set_valid pass"));
    set_valid(1'b0);
    set_valid(1'b1);
    set_valid(1'b1);
    // Every op clears the flag, even one that writes what is already there.
    foreach (ops[i]) begin
      set_valid(1'b1);
      next_cycle();
      wr(ops[i], shadow, .node(4), .sym(0), .weight(0), .yalpha(0), .kind(KIND_NONE));
      next_cycle();
      void'(check(!m_validated[shadow], "model: write left the flag set"));
    end
    // A pass on the shadow, then a swap: the flag travels with its bank.
    set_valid(1'b1);
    do_swap(2);
    set_valid(1'b0);
    next_cycle();
    void'(check(m_validated[m_active] && !m_validated[1-m_active], "model: flags after swap"));
  endtask

  task automatic t_swap();
    int first = m_active;
    // A: one tree, validated; B: another, validated; swap twice rolls back.
    fill_bank(1 - m_active);
    set_valid(1'b1);
    do_swap(5);
    void'(check(m_active != first, "model: no flip"));
    fill_bank(1 - m_active);
    set_valid(1'b0);
    sweep();
    do_swap(0);  // swap of an unvalidated shadow: tree_bank does not check the flag
    sweep();
    do_swap(3);
    sweep();
    do_swap(1);
    sweep();
    void'(check(m_active == first, "model: pointer after four swaps"));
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
    // Upsets before the reset: reset clears headers, weights and alphabet to good parity.
    next_cycle();
    upset(UP_HDR_PAR, 0, 3, 0, 0);
    upset(UP_SYM, 1, 9, 0, 1);
    upset(UP_WEIGHT, 0, 0, 2, 3);
    upset(UP_YALPHA_PAR, 1, 0, 0, 0);
    // Reset while a write strobe and a swap request are pending.
    next_cycle();
    ctl.swap_req = 1'b1;
    walk.walker_idle = 1'b0;
    wr(WROP_NODE, 1 - m_active, .node(9), .sym(1));
    cr.rst_n = 1'b0;
    repeat (3) next_cycle();
    cr.rst_n = 1'b1;
    ctl.swap_req = 1'b0;
    next_cycle();
    void'(check(m_active == 0, "model: pointer after reset"));
    sweep();
    // Operation after reset.
    fill_bank(1);
    set_valid(1'b1);
    do_swap(0);
    sweep();
  endtask

  // Parity of every write: the model's parity bits are the XOR of the written item, compared
  // on both ports for every item; reset and CLEAR leave good parity everywhere.
  task automatic t_parity_write();
    int shadow;
    int perr_before;
    perr_before = perr_seen;
    sweep();  // from reset: every header, weight and the alphabet all-zero, parity 0
    shadow = 1 - m_active;
    // Every weight value and every alphabet value of the shadow bank, odd and even parity.
    for (int w = 0; w < 2 ** W_W; w++) wr(WROP_WEIGHT, shadow, .sym(w % NSYM), .weight(w));
    for (int set = 0; set < 2 ** NRESP; set++) wr(WROP_YALPHA, shadow, .yalpha(set));
    // Headers of every {sync, x}; WR_NODE writes every slot NONE, value 0, parity 0.
    for (int n = 0; n < NODES; n++) begin
      wr(WROP_BRANCH, shadow, .node(n), .resp(n % NRESP), .kind(KIND_LEAF), .value(n));
      wr(WROP_NODE, shadow, .node(n), .sym(n % NSYM), .sync((n / NSYM) % 2));
    end
    sweep();
    // Branch slots of every kind and value; NONE stores value 0 whatever the command's value.
    for (int v = 0; v < 2 ** VAL_W; v++)
      for (int k = 0; k < 3; k++)
        wr(WROP_BRANCH, shadow, .node(v), .resp((v + k) % NRESP), .kind(k), .value(v ^ 5'h15));
    for (int n = 0; n < NODES; n++)
      wr(WROP_BRANCH, shadow, .node(n), .resp(NRESP - 1), .kind(KIND_NONE), .value(31 - n));
    sweep();
    // CLEAR: headers, weights and alphabet back to all-zero with parity 0.
    wr(WROP_CLEAR, shadow);
    sweep();
    // The other bank, after a swap.
    set_valid(1'b1);
    do_swap(0);
    fill_bank(1 - m_active);
    sweep();
    void'(check(perr_seen == perr_before, "a header read with bad parity without an upset"));
  endtask

  // Single-bit upsets of every item kind, in both banks, seen on both read ports: a table of
  // items times random positions and bits.
  task automatic t_parity_upset();
    upset_t items[$];
    // Every node of both banks written, so that every branch slot is known.
    for (int b = 0; b < 2; b++) begin
      fill_bank(1 - m_active);
      for (int n = 0; n < NODES; n++)
      if (!m_used[1-m_active][n]) wr(WROP_NODE, 1 - m_active, .node(n), .sym(n), .sync(n % 2));
      set_valid(1'b1);
      do_swap(0);
    end
    for (int i = 0; i <= int'(UP_YALPHA_PAR); i++) items.push_back(upset_t'(i));
    foreach (items[i])
      for (int trial = 0; trial < 12; trial++) begin
        int bank = trial % 2;
        int node = (trial < 2) ? ((trial == 0) ? 0 : NODES - 1) : $urandom_range(0, NODES - 1);
        int resp = $urandom_range(
            0, (items[i] inside {UP_WEIGHT, UP_WEIGHT_PAR}) ? NSYM - 1 : NRESP - 1
        );
        int bit_index = $urandom_range(0, item_width(items[i]) - 1);
        if (trial < 4) bit_index = (trial % 4 < 2) ? 0 : item_width(items[i]) - 1;
        upset_and_read(items[i], bank, node, resp, bit_index);
      end
    // An upset stays until the item is rewritten: a write restores good parity.
    next_cycle();
    upset(UP_VALUE, 1 - m_active, 5, 2, 3);
    upset(UP_HDR_PAR, 1 - m_active, 6, 0, 0);
    upset(UP_WEIGHT, 1 - m_active, 0, 1, 0);
    upset(UP_YALPHA, 1 - m_active, 0, 0, 2);
    sweep();
    wr(WROP_BRANCH, 1 - m_active, .node(5), .resp(2), .kind(KIND_CHILD), .value(9));
    wr(WROP_NODE, 1 - m_active, .node(6), .sym(1), .sync(0));
    wr(WROP_WEIGHT, 1 - m_active, .sym(1), .weight(6));
    wr(WROP_YALPHA, 1 - m_active, .yalpha(4'b1011));
    sweep();
    void'(check(perr_seen > 0, "no parity error seen"));
  endtask

  // The candidate header ports: every port names every node of either bank, written with every
  // header value (used, sync, symbol) and parity bit, and after header upsets; port r names node
  // (n + r) mod NODES, so each port reads a different node in the same cycle.
  task automatic cand_sweep();
    for (int b = 0; b < 2; b++)
      for (int n = 0; n < NODES; n++) begin
        next_cycle();
        walk.rd_bank = 1'(b);
        walk.rd_node = NODE_W'(n);
        for (int r = 0; r < NRESP; r++) walk.cand_node[r] = NODE_W'((n + r) % NODES);
      end
  endtask

  task automatic t_cand_ports();
    int reads_before = cand_read_count;
    cand_sweep();  // reset state: every header all-zero with good parity
    for (int round = 0; round < 2 * (1 << (X_W + 2)); round++) begin
      // Headers of the shadow bank cycle through every value of {sync, x}; a CLEAR now and then.
      int shadow = 1 - m_active;
      if (round % 5 == 4) wr(WROP_CLEAR, shadow);
      for (int n = 0; n < NODES; n++)
      if ((n + round) % 3 != 0)
        wr(WROP_NODE, shadow, .node(n), .sym((n + round) % NSYM), .sync(((n + round) / NSYM) % 2));
      cand_sweep();
      // Upsets of header bits and parity bits, seen on the candidate ports as stored.
      for (int k = 0; k < 4; k++) begin
        int node = $urandom_range(0, NODES - 1);
        next_cycle();
        case (k)
          0: upset(UP_USED, shadow, node, 0, 0);
          1: upset(UP_SYNC, shadow, node, 0, 0);
          2: upset(UP_SYM, shadow, node, 0, $urandom_range(0, X_W - 1));
          default: upset(UP_HDR_PAR, shadow, node, 0, 0);
        endcase
      end
      cand_sweep();
      set_valid(1'b1);
      do_swap(round % 3);
    end
    void'(check(
        cand_read_count - reads_before >= 2 * NODES * NRESP * 16,
        $sformatf(
            "%0d candidate reads", cand_read_count - reads_before)
    ));
  endtask

  // The validator's read port on either bank, independent of the pointer and of the walker's
  // port, while both change every cycle.
  task automatic t_rd_bank();
    fill_bank(1 - m_active);
    set_valid(1'b1);
    do_swap(0);
    fill_bank(1 - m_active);
    for (int i = 0; i < 400; i++) begin
      next_cycle();
      if (i % 50 == 0) begin
        ctl.swap_req = 1'b1;
        walk.walker_idle = 1'b1;
      end else ctl.swap_req = 1'b0;
      val.rd_bank = 1'(i % 2 == 0 ? m_active : 1 - m_active);
    end
    ctl.swap_req = 1'b0;
    sweep();
  endtask

  // The flag rules and the same-edge table: one edge per row, with the flags before it set up
  // first; the expected flags after it are written by hand from the specification.
  typedef struct {
    string what;
    bit pre_valid_shadow;
    bit pre_valid_active;
    int wr_bank;  // -1 none, 0 shadow, 1 active (relative to the pointer before the edge)
    logic [2:0] wr_op;
    bit swap;
    int sv_bank;  // -1 none, 0 shadow, 1 active
    bit sv_pass;
    int be_bank;  // -1 none, 0 shadow, 1 active (the walker's bank)
    bit exp_valid_old_shadow;  // flags after the edge, named by the role before the edge
    bit exp_valid_old_active;
    bit exp_written;  // the write changed the named bank
  } flag_case_t;

  flag_case_t flag_cases[$] = '{
      '{"pass on the shadow sets it", 0, 1, -1, WROP_NODE, 0, 0, 1, -1, 1, 1, 0},
      '{"pass on the active bank does not set it", 1, 0, -1, WROP_NODE, 0, 1, 1, -1, 1, 0, 0},
      '{"pass on the active bank keeps it set", 0, 1, -1, WROP_NODE, 0, 1, 1, -1, 0, 1, 0},
      '{"fail on the shadow clears it", 1, 1, -1, WROP_NODE, 0, 0, 0, -1, 0, 1, 0},
      '{"fail on the active bank clears it", 1, 1, -1, WROP_NODE, 0, 1, 0, -1, 1, 0, 0},
      '{"bank_err clears the walker's bank", 1, 1, -1, WROP_NODE, 0, -1, 0, 1, 1, 0, 0},
      '{"bank_err on the shadow bank", 1, 1, -1, WROP_NODE, 0, -1, 0, 0, 0, 1, 0},
      '{"write + swap: refused, pointer flips", 1, 1, 0, WROP_NODE, 1, -1, 0, -1, 1, 1, 0},
      '{"CLEAR + swap: refused", 1, 1, 0, WROP_CLEAR, 1, -1, 0, -1, 1, 1, 0},
      '{"write to active + swap: refused", 1, 1, 1, WROP_WEIGHT, 1, -1, 0, -1, 1, 1, 0},
      '{"write + pass, same bank: cleared", 1, 1, 0, WROP_BRANCH, 0, 0, 1, -1, 0, 1, 1},
      '{"CLEAR + pass, same bank: cleared", 0, 1, 0, WROP_CLEAR, 0, 0, 1, -1, 0, 1, 1},
      '{"refused write to active + pass on shadow", 0, 1, 1, WROP_NODE, 0, 0, 1, -1, 1, 1, 0},
      '{"bank_err + pass, same bank (active)", 0, 1, -1, WROP_NODE, 0, 1, 1, 1, 0, 0, 0},
      '{"bank_err + pass, same bank (shadow)", 0, 1, -1, WROP_NODE, 0, 0, 1, 0, 0, 1, 0},
      '{"bank_err on active + pass on shadow", 0, 1, -1, WROP_NODE, 0, 0, 1, 1, 1, 0, 0},
      '{"pass on shadow + swap: set, now active", 0, 1, -1, WROP_NODE, 1, 0, 1, -1, 1, 1, 0},
      '{"pass on active + swap: not set", 0, 0, -1, WROP_NODE, 1, 1, 1, -1, 0, 0, 0},
      '{"fail on shadow + swap: cleared", 1, 1, -1, WROP_NODE, 1, 0, 0, -1, 0, 1, 0},
      '{"write + swap + pass on shadow: set", 0, 1, 0, WROP_YALPHA, 1, 0, 1, -1, 1, 1, 0},
      '{"write + pass + bank_err, same bank", 1, 1, 0, WROP_WEIGHT, 0, 0, 1, 0, 0, 1, 1}
  };

  // Brings the flags to the wanted state through the ports only (pass to set, swaps to reach
  // the active bank).
  task automatic set_flags(input bit shadow_valid, input bit active_valid);
    set_valid(active_valid);
    do_swap(0);
    set_valid(shadow_valid);
    next_cycle();
    if (m_validated[1-m_active] != shadow_valid || m_validated[m_active] != active_valid)
      fatal_error("bench: flag setup");
  endtask

  task automatic t_flags();
    foreach (flag_cases[i]) begin
      flag_case_t flag_row = flag_cases[i];
      int old_active;
      int old_shadow;
      int writes_before;
      set_flags(flag_row.pre_valid_shadow, flag_row.pre_valid_active);
      old_active = m_active;
      old_shadow = 1 - m_active;
      writes_before = write_count;
      next_cycle();
      if (flag_row.wr_bank >= 0)
        drive_wr(flag_row.wr_op, (flag_row.wr_bank == 0) ? old_shadow : old_active, .node(11),
                 .sym(2), .resp(1), .kind(KIND_CHILD), .value(13), .weight(7), .yalpha(5));
      if (flag_row.swap) begin
        ctl.swap_req = 1'b1;
        walk.walker_idle = 1'b1;
      end else walk.walker_idle = 1'($urandom);
      if (flag_row.sv_bank >= 0) begin
        val.set_valid = 1'b1;
        val.set_pass  = flag_row.sv_pass;
        val.set_bank  = 1'((flag_row.sv_bank == 0) ? old_shadow : old_active);
      end
      if (flag_row.be_bank >= 0) begin
        walk.bank_err = 1'b1;
        walk.rd_bank  = 1'((flag_row.be_bank == 0) ? old_shadow : old_active);
      end
      next_cycle();
      ctl.swap_req = 1'b0;
      #1;
      void'(check_eq(
          {
            ctl.validated[old_shadow], ctl.validated[old_active]
          },
          {
            flag_row.exp_valid_old_shadow, flag_row.exp_valid_old_active
          },
          {
            flag_row.what, ": validated {old shadow, old active}"
          }
      ));
      void'(check_eq(
          ctl.active_bank,
          ((flag_row.swap ? old_shadow : old_active) != 0),
          {
            flag_row.what, ": active_bank"
          }
      ));
      void'(check_eq(
          walk.active_validated,
          ctl.validated[ctl.active_bank],
          {
            flag_row.what, ": active_validated"
          }
      ));
      void'(check(
          (write_count != writes_before) == flag_row.exp_written,
          {
            flag_row.what, ": write taken or refused"
          }
      ));
      sweep();
    end
  endtask

  task automatic t_random(input int ops);
    for (int i = 0; i < ops; i++) begin
      int choice = $urandom_range(0, 99);
      int bank = ($urandom_range(0, 3) == 0) ? m_active : 1 - m_active;
      if (choice < 12)
        wr(WROP_NODE, bank, .node($urandom_range(0, NODES - 1)), .sym($urandom),
           .sync($urandom_range(0, 1)));
      else if (choice < 38)
        wr(WROP_BRANCH, bank, .node($urandom_range(0, NODES - 1)), .resp($urandom),
           .kind($urandom_range(0, 2)), .value($urandom));
      else if (choice < 46) wr(WROP_WEIGHT, bank, .sym($urandom), .weight($urandom));
      else if (choice < 51) wr(WROP_YALPHA, bank, .yalpha($urandom));
      else if (choice < 53) wr(WROP_CLEAR, bank);
      else if (choice < 60) set_valid(1'($urandom), $urandom_range(0, 1));
      else if (choice < 64) do_swap($urandom_range(0, 6));
      else if (choice < 65) do_reset($urandom_range(1, 3));
      else if (choice < 68) begin
        // A strobe mix at one edge: write, swap, set_valid and bank_err in any combination.
        next_cycle();
        if ($urandom_range(0, 1))
          drive_wr(3'($urandom_range(0, 4)), $urandom_range(0, 1), .node($urandom), .sym($urandom),
                   .sync($urandom), .resp($urandom), .kind($urandom_range(0, 2)), .value($urandom),
                   .weight($urandom), .yalpha($urandom));
        // cmd_rx drops swap_req only after swap_ack: here a request is always taken at once.
        ctl.swap_req = 1'($urandom);
        walk.walker_idle = ctl.swap_req || 1'($urandom);
        val.set_valid = 1'($urandom);
        walk.bank_err = 1'($urandom);
        next_cycle();
        ctl.swap_req = 1'b0;
      end else if (choice < 71) begin
        upset_t item = upset_t'($urandom_range(0, int'(UP_YALPHA_PAR)));
        next_cycle();
        upset(item, $urandom_range(0, 1), $urandom_range(0, NODES - 1), $urandom_range(0, 3),
              $urandom_range(0, item_width(item) - 1));
      end else begin
        next_cycle();
        walk.walker_idle = 1'($urandom);
        walk.bank_err = ($urandom_range(0, 9) == 0);
      end
    end
    sweep();
  endtask

  initial begin
    int ops;
    m_known = 1'b0;
    ctl.swap_req = 1'b0;
    walk.walker_idle = 1'b0;
    walk.rd_bank = 1'b0;
    walk.rd_node = '0;
    val.rd_bank = 1'b0;
    val.rd_node = '0;
    idle_fields();
    if (!$value$plusargs("test=%s", name)) name = "random";
    if (!$value$plusargs("ops=%d", ops)) ops = 5000;
    test_start(name);
    cr.rst_n = 1'b0;
    repeat (3) next_cycle();
    cr.rst_n = 1'b1;
    // Reset state: pointer A, both banks empty with good parity, nothing validated.
    sweep();
    case (name)
      "write_ops": t_write_ops();
      "active_refused": t_active_refused();
      "validated": t_validated();
      "swap": t_swap();
      "reset": t_reset();
      "parity_write": t_parity_write();
      "parity_upset": t_parity_upset();
      "rd_bank": t_rd_bank();
      "cand_ports": t_cand_ports();
      "flags": t_flags();
      "random": t_random(ops);
      default: fatal_error($sformatf("unknown test %s", name));
    endcase
    repeat (3) next_cycle();
    $display(
        "tree_bank %s: %0d writes, %0d refused, %0d swaps, %0d upsets, %0d port reads, %0d candidate port reads",
        name, write_count, refused_count, swap_count, upset_count, read_count, cand_read_count);
    test_finish(64);
  end
endmodule

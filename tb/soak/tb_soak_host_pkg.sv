// tb_soak_host_pkg: the soak's stimulus. A constrained-random stream of every command, legal and
// illegal, with random peers, storage upsets and resets. Commands whose outcome depends on the
// cycle of an experiment boundary are sent only where the pins fix that outcome.
package tb_soak_host_pkg;
  import twig_seq_pkg::*;
  import tb_common_pkg::pins_t;
  import tb_common_pkg::upset_t;
  import tb_common_pkg::SRC_CMD;
  import tb_scoreboard_pkg::*;
  import tb_target_pkg::*;
  import tb_lin_recon_pkg::*;
  import tb_res_monitor_pkg::*;
  import tb_irq_check_pkg::*;
  import tb_soak_model_pkg::*;

  localparam int WAIT_LIMIT = 40_000;  // longest wait for cmd_ready (a SWAP waits a boundary)
  localparam int WINDOW_TRIES = 3_000;  // cycles a windowed command waits for its window
  localparam int HOLD_MARGIN = 200;  // cycles of t left when a held response's window opens
  localparam int HELD_IDLE = 0;
  localparam int HELD_RUN = 1;
  localparam int HELD_ANY = 2;

  // Shared per-cycle view: the rising edge that ends a cycle triggers `tick` once every monitor
  // has seen that cycle's pins.
  class tb_soak_sync;
    event tick;
    longint unsigned cycle;
    pins_t pins;
    upset_t upsets[$];  // deposited by the bench module in the middle of the current cycle
  endclass

  class tb_soak_host;
    virtual tb_twig_seq_if vif;
    tb_soak_sync sync;
    tb_scoreboard sb;
    tb_target target;
    tb_lin_recon recon;
    tb_res_monitor monitor;
    tb_irq_check irq_chk;
    tb_soak_model model;

    // Read by the bench module every cycle.
    bit lin_pause;  // no lin samples
    int lin_rate;  // percent of cycles with a sample
    bit lin_fault_next;  // flip outputs of the next sample
    bit hold_responses;  // the target delays every response while set

    longint unsigned last_cmd_cycle;
    int resstall_saved;
    int unsigned commands_sent;
    int unsigned windows_missed;
    int unsigned resets_done;
    int used_nodes[$];  // nodes of the last tree written, for targeted reads and upsets

    function new(virtual tb_twig_seq_if vif, tb_soak_sync sync, tb_scoreboard sb, tb_target target,
                 tb_lin_recon recon, tb_res_monitor monitor, tb_soak_model model);
      this.vif = vif;
      this.sync = sync;
      this.sb = sb;
      this.target = target;
      this.recon = recon;
      this.monitor = monitor;
      this.model = model;
      lin_pause = 0;
      lin_rate = 60;
      lin_fault_next = 0;
      hold_responses = 0;
      last_cmd_cycle = 0;
      commands_sent = 0;
      windows_missed = 0;
      resets_done = 0;
    endfunction

    static function int pick(int low, int high);
      return int'($urandom_range(high, low));
    endfunction

    static function bit chance(int percent);
      return $urandom_range(99, 0) < percent;
    endfunction

    // Waits for the next rising edge, then past it, so the registered outputs of the new cycle
    // are visible on vif and the model has seen the cycle that ended.
    task automatic next_cycle();
      @(sync.tick);
      #1;
    endtask

    task automatic idle(int cycles);
      repeat (cycles) next_cycle();
    endtask

    // The reserved bits of each command (those its layout does not list): the host should
    // write 0 and the design ignores them. READ's fields an item does not use are left alone.
    static function logic [31:0] reserved_bits(logic [31:0] word);
      case (word[31:28])
        OPC_NOP, OPC_SWAP, OPC_ABORT, OPC_STATUS: return 32'h0FFF_FFFF;
        OPC_CLEAR: return 32'h07FF_FFFF;
        OPC_SET_WEIGHT: return 32'h07FF_F000;
        OPC_SET_YALPHA: return 32'h07FF_0000;
        OPC_WR_NODE: return 32'h07E0_E0FF;
        OPC_WR_BRANCH: return 32'h07E0_0C00;
        OPC_SET_BUDGET: return 32'h0FFF_0000;
        OPC_SET_LIN_ROW: return 32'h0800_0000;
        OPC_SET_LIN: return 32'h0FFF_FFF0;
        OPC_VALIDATE: return 32'h0FFF_FFFE;
        // RUN: stop [14] is reserved without periodic [13]; the periodic bit itself never is.
        OPC_RUN: return word[F_PERIODIC_BIT] ? 32'h0FFF_8F00 : 32'h0FFF_CF00;
        OPC_READ: return 32'h0000_00FF;
        default:  // OPC_EXT by sub-opcode; an unknown sub-opcode takes anything
        case (word[F_SUB_LSB+:F_SUB_W])
          SUB_LIN_TEST: return 32'h00FF_FF00;
          SUB_TRACE_MODE: return 32'h00FF_FFFC;
          SUB_IRQ_MASK, SUB_IRQ_CLEAR: return 32'h00FF_0000;
          SUB_SET_PERIOD: return 32'h0000_0000;
          SUB_READ_EXT: return 32'h000F_FFE0;
          default: return 32'h00FF_FFFF;
        endcase
      endcase
    endfunction

    // Drives one word for the current cycle, where cmd_ready is already known high, so it is
    // taken in this cycle. Now and then its reserved bits are set.
    task automatic drive(logic [31:0] word);
      if (chance(15)) word |= reserved_bits(word) & $urandom;
      vif.cmd_valid  = 1'b1;
      vif.cmd_data   = word;
      last_cmd_cycle = sync.cycle + 1;
      commands_sent++;
      next_cycle();
      vif.cmd_valid = 1'b0;
      vif.cmd_data  = $urandom;
    endtask

    task automatic wait_ready();
      int waited;
      waited = 0;
      while (!vif.cmd_ready) begin
        if (++waited > WAIT_LIMIT)
          $fatal(
              1,
              "[cycle %0d] soak: cmd_ready low for %0d cycles (%s)",
              sync.cycle,
              WAIT_LIMIT,
              sb.pending_str()
          );
        next_cycle();
      end
    endtask

    // Any command whose outcome does not depend on the cycle it is taken in.
    task automatic send(logic [31:0] word);
      wait_ready();
      // No RUN in the cycle after an accepted RUN: its busy is not up yet.
      if (word[31:28] == OPC_RUN && model.run_seen && sync.cycle == model.run_cycle) next_cycle();
      wait_ready();
      drive(word);
    endtask

    // A command that depends on the experiment boundary: sent only in a cycle where the
    // model's boundary_safe holds (see there); dropped if no such cycle comes soon.
    task automatic send_boundary(logic [31:0] word);
      for (int i = 0; i < WINDOW_TRIES; i++) begin
        if (vif.cmd_ready && model.boundary_safe(vif.busy, sync.cycle + 1)) begin
          drive(word);
          return;
        end
        next_cycle();
      end
      windows_missed++;
    endtask

    // Waits until every cmd_rx word expected so far has been seen on res.
    task automatic wait_cmd_words();
      int waited;
      waited = 0;
      while (sb.pending(
          SRC_CMD
      ) != 0) begin
        if (++waited > WAIT_LIMIT)
          $fatal(
              1,
              "[cycle %0d] soak: cmd_rx word not on res after %0d cycles (%s)",
              sync.cycle,
              WAIT_LIMIT,
              sb.pending_str()
          );
        next_cycle();
      end
    endtask

    // ------------------------------------------------------------ word builders
    static function logic [31:0] opc(logic [3:0] code);
      return {code, 28'h0};
    endfunction

    static function logic [31:0] w_clear(int bank);
      return opc(OPC_CLEAR) | (32'(bank) << BANK_BIT);
    endfunction

    static function logic [31:0] w_weight(int bank, int sym, int weight);
      return opc(OPC_SET_WEIGHT) | (32'(bank) << BANK_BIT) | (32'(sym) << F_SYM_LSB) | 32'(weight);
    endfunction

    static function logic [31:0] w_yalpha(int bank, int set);
      return opc(OPC_SET_YALPHA) | (32'(bank) << BANK_BIT) | 32'(set);
    endfunction

    static function logic [31:0] w_node(int bank, int node, int sync_flag, int sym);
      return opc(OPC_WR_NODE) | (32'(bank) << BANK_BIT) | (32'(node) << F_NODE_LSB) |
          (32'(sync_flag) << F_SYNC_BIT) | (32'(sym) << F_SYM_LSB);
    endfunction

    static function logic [31:0] w_branch(int bank, int node, int resp, int kind, int value);
      return opc(OPC_WR_BRANCH) | (32'(bank) << BANK_BIT) | (32'(node) << F_NODE_LSB) |
          (32'(resp) << F_RESP_LSB) | (32'(kind) << F_KIND_LSB) | 32'(value);
    endfunction

    static function logic [31:0] w_read(int item, int bank, int node, int resp, int sym, int row);
      return opc(OPC_READ) | (32'(bank) << BANK_BIT) | (32'(row) << F_ROW_LSB) |
          (32'(item) << F_ITEM_LSB) | (32'(node) << F_NODE_LSB) | (32'(resp) << F_RESP_LSB) |
          (32'(sym) << F_SYM_LSB);
    endfunction

    static function logic [31:0] w_run(int count, bit quiet);
      return opc(OPC_RUN) | (32'(quiet) << F_QUIET_BIT) | 32'(count);
    endfunction

    static function logic [31:0] w_ext(int sub, int bits);
      return opc(OPC_EXT) | (32'(sub) << F_SUB_LSB) | 32'(bits);
    endfunction

    function int shadow();
      return 1 - model.active;
    endfunction

    // ------------------------------------------------------------ trees
    // A random tree in the shadow bank: increasing node indices, CHILD, LEAF and NONE branches,
    // sync nodes; with `fault`, one of VALIDATE's fail reasons.
    task automatic write_tree(bit fault);
      int bank;
      int count;
      int nodes[$];
      int kind_fault;
      int next;
      bank = shadow();
      if (chance(60)) send(w_clear(bank));
      for (int s = 0; s < NUM_SYM; s++) send(w_weight(bank, s, chance(8) ? 0 : pick(1, 15)));
      send(w_yalpha(bank, chance(75) ? 'hF : pick(1, 15)));
      nodes.push_back(0);
      next = 0;
      if (chance(10)) begin
        // A long chain: paths of up to NODES symbols and the widest weight sums.
        count = pick(20, NODES);
        for (int i = 1; i < count; i++) nodes.push_back(i);
      end else begin
        count = chance(20) ? pick(8, 16) : pick(1, 6);
        for (int i = 1; i < count && next < NODES - 1; i++) begin
          next = pick(next + 1, (next + 6 < NODES - 1) ? next + 6 : NODES - 1);
          nodes.push_back(next);
        end
      end
      kind_fault = fault ? pick(0, 3) : -1;
      used_nodes = nodes;
      foreach (nodes[i]) begin
        int node;
        int sync_flag;
        node = nodes[i];
        if (kind_fault == 0 && node == 0) continue;  // NO_ROOT
        sync_flag = chance(15);
        send(w_node(bank, node, sync_flag, pick(0, NUM_SYM - 1)));
        for (int r = 0; r < (sync_flag ? 1 : NUM_RESP); r++) begin
          int roll;
          roll = pick(0, 99);
          if (i + 1 < nodes.size() && roll < 45)
            send(w_branch(bank, node, r, KIND_CHILD, nodes[pick(i+1, nodes.size()-1)]));
          else if (roll < 85) send(w_branch(bank, node, r, KIND_LEAF, pick(0, (1 << LABEL_W) - 1)));
          else if (chance(30)) send(w_branch(bank, node, r, KIND_NONE, pick(0, 255)));
        end
      end
      case (kind_fault)
        1: send(w_weight(bank, pick(0, NUM_SYM - 1), 0));  // BAD_SYMBOL, if that symbol is used
        2: begin  // BAD_CHILD: a child that is unused or not above its parent
          int node;
          node = nodes[pick(0, nodes.size()-1)];
          send(w_branch(
               bank, node, 0, KIND_CHILD, chance(50) ? pick(0, node) : pick(node, NODES - 1)));
        end
        3: send_boundary(opc(OPC_SET_BUDGET) | 32'(pick(0, 20)));  // OVER_BUDGET for most trees
        default: ;
      endcase
    endtask

    // ------------------------------------------------------------ single commands
    // One random command of those whose outcome is fixed whatever cycle it is taken in:
    // writes (shadow or active), range errors, unknown opcodes, reads, VALIDATE of the shadow,
    // lin_chk configuration, LIN_TEST, NOP.
    task automatic random_command();
      int roll;
      int bank;
      roll = pick(0, 99);
      bank = chance(80) ? shadow() : model.active;
      if (roll < 8) send(w_ext(pick(7, 15), pick(0, 255)));  // UNKNOWN_OP
      else if (roll < 20) send(range_error());
      else if (roll < 30) begin
        case (pick(
            0, 4
        ))
          0: send(w_weight(bank, pick(0, NUM_SYM - 1), pick(0, 15)));
          1: send(w_yalpha(bank, pick(0, 15)));
          2: send(w_node(bank, pick(0, NODES - 1), pick(0, 1), pick(0, NUM_SYM - 1)));
          3:
          send(w_branch(bank, pick(0, NODES - 1), pick(0, NUM_RESP - 1), pick(0, 2), pick(0, 31)));
          default: send(w_clear(bank));
        endcase
      end else if (roll < 50) send(random_read());
      else if (roll < 57) send(opc(OPC_VALIDATE));
      else if (roll < 63) send(opc(OPC_NOP));
      else if (roll < 70)
        send(opc(OPC_SET_LIN_ROW) | (32'(pick(0, L - 1)) << F_ROW_LSB) | 32'(pick(
             0, (1 << (M * K_MAX)) - 1)));
      else if (roll < 76) set_lin(pick(0, K_MAX));
      else if (roll < 84) send(w_ext(SUB_LIN_TEST, pick(1, (1 << L) - 1)));
      else if (roll < 92) send(w_run(pick(1, 4), chance(40)));  // BUSY while a RUN goes on
      else if (!model.validated[shadow()]) send(opc(OPC_SWAP));  // NOT_VALIDATED, any cycle
      else send_boundary(opc(OPC_SWAP));
    endtask

    // Every RANGE case encodable at the default parameters.
    function logic [31:0] range_error();
      int bank;
      bank = pick(0, 1);
      case (pick(
          0, 15
      ))
        0: return w_weight(bank, pick(NUM_SYM, 15), pick(0, 15));
        1: return w_weight(bank, pick(0, NUM_SYM - 1), pick(1 << W_W, 255));
        2: return w_yalpha(bank, pick(0, 15) | (1 << pick(NUM_RESP, 15)));
        3: return w_node(bank, pick(0, NODES - 1), pick(0, 1), pick(NUM_SYM, 15));
        4: return w_branch(bank, pick(0, NODES - 1), pick(NUM_RESP, 15), pick(0, 2), pick(0, 31));
        5: return w_branch(bank, pick(0, NODES - 1), pick(0, NUM_RESP - 1), 3, pick(0, 255));
        6:
        return w_branch(
            bank, pick(0, NODES - 1), pick(0, NUM_RESP - 1), KIND_CHILD, pick(NODES, 255)
        );
        7:
        return w_branch(
            bank, pick(0, NODES - 1), pick(0, NUM_RESP - 1), KIND_LEAF, pick(1 << LABEL_W, 255)
        );
        8: return opc(OPC_SET_BUDGET) | 32'(pick(1 << SUM_W, 65535));
        9: return opc(OPC_SET_LIN_ROW) | (32'(pick(L, 7)) << F_ROW_LSB) | 32'(pick(0, 255));
        10:
        return opc(
            OPC_SET_LIN_ROW
        ) | (32'(pick(
            0, L - 1
        )) << F_ROW_LSB) | (32'(1) << pick(
            M * K_MAX, 23
        ));
        11: return opc(OPC_SET_LIN) | 32'(pick(K_MAX + 1, 15));
        12: return w_run(0, chance(50));
        13: return w_read(RD_BRANCH, bank, pick(0, NODES - 1), pick(NUM_RESP, 15), 0, 0);
        14:
        return chance(
            50
        ) ? w_read(
            RD_WEIGHT, bank, 0, 0, pick(NUM_SYM, 15), 0
        ) : w_read(
            chance(50) ? RD_ROW_STAGED : RD_ROW_ACTIVE, 0, 0, 0, 0, pick(L, 7)
        );
        default: return w_ext(SUB_LIN_TEST, chance(50) ? 0 : (pick(1, 255) | (1 << pick(L, 7))));
      endcase
    endfunction

    // The 2.0 commands whose outcome does not depend on the cycle: TRACE_MODE, IRQ_MASK and
    // IRQ_CLEAR (the bench's irq model follows them in every cycle), SET_PERIOD outside a
    // periodic check, READ_EXT of the period (and of the counters with no check or RUN going),
    // and their RANGE cases.
    task automatic v2_command();
      case (pick(
          0, 9
      ))
        0, 1: send(w_ext(SUB_TRACE_MODE, pick(0, 3)));
        2: send(w_ext(SUB_IRQ_MASK, pick(0, (1 << IRQ_N) - 1)));
        3: send(w_ext(SUB_IRQ_CLEAR, pick(0, (1 << IRQ_N) - 1)));
        4:
        send(w_ext(chance(50) ? SUB_IRQ_MASK : SUB_IRQ_CLEAR, pick(0, 511) | (1 << pick(IRQ_N, 15))
             ));
        5: send(w_ext(SUB_SET_PERIOD, pick(0, PERIOD_MIN - 1)));  // RANGE
        6: if (!model.per_active) send(w_ext(SUB_SET_PERIOD, pick(PERIOD_MIN, 5000)));
        7: send(w_ext(SUB_READ_EXT, pick(XI_STATE2 + 1, 15) << F_XITEM_LSB));  // RANGE
        8: send(w_ext(SUB_READ_EXT, 32'(XI_PERIOD) << F_XITEM_LSB));
        default:
        if (model.idle_now(vif.busy, sync.cycle + 1) && !model.per_active && vif.cmd_ready)
          drive(w_ext(SUB_READ_EXT, pick(XI_PER_DONE, XI_PER_OVERRUN) << F_XITEM_LSB));
      endcase
    endtask

    // A tree every experiment of which presents the root's x (root used, within the budget)
    // and a bank with good parity everywhere: a period's RUN starts with an x on the pins.
    function bit periodic_ready();
      int b;
      b = model.active;
      if (!model.validated[b] || !model.node_used[b][0]) return 0;
      if (model.weight_of(b, 0) > model.budget) return 0;
      if (model.yalpha_bad(b)) return 0;
      for (int s = 0; s < NUM_SYM; s++) if (model.weight_bad(b, s)) return 0;
      for (int n = 0; n < NODES; n++) begin
        if (model.hdr_bad(b, n)) return 0;
        if (model.node_used[b][n])
          for (int r = 0; r < NUM_RESP; r++) if (model.branch_bad(b, n, r)) return 0;
      end
      return 1;
    endfunction

    // A periodic check: every response answers within a cycle and res is never stalled, so
    // each period's RUN (at most n * (2 * NODES + 2) cycles and its SUMMARY) ends well before
    // the next period start. Now and then an illegal response fails a period. During it only
    // commands whose outcome does not depend on the cycle, a RUN (PERIODIC); then ABORT away
    // from a period start and away from a repeat boundary, or the check ends on its own
    // (stop after a failing period); then the counters are read.
    task automatic periodic_check();
      int count;
      int period;
      int cycles;
      int next_tab[];
      int out_tab [];
      bit stop;
      bit found;
      found = 0;
      for (int i = 0; i < WINDOW_TRIES && !found; i++) begin
        found = vif.cmd_ready && sync.cycle > last_cmd_cycle + 3 && sb.pending(SRC_CMD) == 0 &&
            model.idle_now(vif.busy, sync.cycle + 1) && periodic_ready();
        if (!found) next_cycle();
      end
      if (!found) begin
        windows_missed++;
        return;
      end
      target.set_latency(1, 1);
      target.xstall_percent = 0;
      target.mute_left = 0;
      monitor.resstall_percent = 0;
      // A table whose every transition answers: no TIMEOUT stretches a RUN past its period.
      next_tab = new[4 * NUM_SYM];
      out_tab = new[4 * NUM_SYM];
      foreach (next_tab[i]) begin
        next_tab[i] = pick(0, 3);
        out_tab[i]  = pick(0, NUM_RESP - 1);
      end
      target.set_table(4, NUM_SYM, NUM_RESP, next_tab, out_tab);
      count  = pick(1, 3);
      // Stop on fail is left to the directed case periodic_stop.
      stop   = 0;
      period = count * (2 * NODES + 8) + 40 + pick(0, 200);
      send(w_ext(SUB_SET_PERIOD, period));
      irq_chk.plan_overruns('{});
      send(w_run(count, 0) | (32'(1) << F_PERIODIC_BIT) | (32'(stop) << F_STOP_BIT));
      cycles = pick(2, 6) * period;
      for (int c = 0; c < cycles && model.per_active; c++) begin
        if (chance(2)) begin
          case (pick(
              0, 5
          ))
            0: send(w_run(pick(1, 4), chance(50)));  // PERIODIC
            1: send(w_ext(SUB_READ_EXT, 32'(XI_PERIOD) << F_XITEM_LSB));
            2: send(w_ext(SUB_TRACE_MODE, pick(0, 3)));
            3: send(w_ext(SUB_IRQ_CLEAR, pick(0, (1 << IRQ_N) - 1)));
            4: begin
              target.illegal_value = pick(0, NUM_RESP - 1);
              target.illegal_left  = 1;
              next_cycle();
            end
            default: send(opc(OPC_NOP));
          endcase
        end else next_cycle();
      end
      if (model.per_active) begin
        found = 0;
        for (int i = 0; i < WAIT_LIMIT && !found; i++) begin
          longint unsigned strobe;
          strobe = sync.cycle + 2;
          found = vif.cmd_ready && model.per_active &&
              !(strobe + 2 >= model.per_next && strobe <= model.per_next + 2) &&
              !(strobe <= model.per_next - period + 2) &&
              (model.exp_state == E_WAIT_X || model.exp_state == E_WAIT_Y ||
               (!model.run_active && !model.boundary_pending));
          if (!found) next_cycle();
        end
        if (model.per_active) drive(opc(OPC_ABORT));
      end
      for (int i = 0; i < WAIT_LIMIT && (vif.busy || sb.outstanding() != 0); i++) next_cycle();
      idle(3);
      for (int item = XI_PER_DONE; item <= XI_PER_OVERRUN; item++)
        send(w_ext(SUB_READ_EXT, item << F_XITEM_LSB));
      target.illegal_left = 0;
    endtask

    // A READ of any item but LIN_K (sent in a quiet window), of a branch slot only once known.
    function logic [31:0] random_read();
      int bank;
      int node;
      int resp;
      bank = pick(0, 1);
      node = (used_nodes.size() > 0 && chance(70)) ? used_nodes[pick(0, used_nodes.size()-1)] :
          pick(0, NODES - 1);
      case (pick(
          0, 6
      ))
        0: return w_read(RD_NODE, bank, node, 0, 0, 0);
        1, 2: begin
          resp = pick(0, NUM_RESP - 1);
          if (model.branch_known[bank][node][resp])
            return w_read(RD_BRANCH, bank, node, resp, 0, 0);
          return w_read(RD_NODE, bank, node, 0, 0, 0);
        end
        3: return w_read(RD_WEIGHT, bank, 0, 0, pick(0, NUM_SYM - 1), 0);
        4: return w_read(RD_YALPHA, bank, 0, 0, 0, 0);
        5: return w_read(RD_BUDGET, 0, 0, 0, 0, 0);
        default:
        return w_read(chance(50) ? RD_ROW_STAGED : RD_ROW_ACTIVE, 0, 0, 0, 0, pick(0, L - 1));
      endcase
    endfunction

    // SET_BUDGET, SWAP, ABORT, CLEAR_FAIL and VALIDATE of the active bank in a boundary-safe
    // cycle (no RUN at all, or the current experiment's x seen and its end not yet reached).
    task automatic boundary_command();
      case (pick(
          0, 5
      ))
        0:
        send_boundary(opc(OPC_SET_BUDGET) | 32'(chance(60) ? pick(20, (1 << SUM_W) - 1) : pick(0, 25
                      )));
        1, 2: send_boundary(opc(OPC_SWAP));
        3: send_boundary(opc(OPC_ABORT));
        4: begin
          // The port checker follows one CLEAR_FAIL at a time (fail low two cycles after it).
          send_boundary(w_ext(SUB_CLEAR_FAIL, 0));
          idle(2);
        end
        default: begin
          // The re-check changes the walker's bank flag at its end: no RUN in progress.
          for (int i = 0; i < WINDOW_TRIES; i++) begin
            if (vif.cmd_ready && model.idle_now(vif.busy, sync.cycle + 1)) begin
              drive(opc(OPC_VALIDATE) | 32'(1));
              return;
            end
            next_cycle();
          end
          windows_missed++;
        end
      endcase
    endtask

    // SET_LIN. The top-level bench's lin_chk model times a mismatch flagged in the commit cycle
    // against the new k's k+1 target, not its own configuration's: with k lowered by two or more,
    // no sample is driven from the cycle before the word until the commit is done.
    task automatic set_lin(int k);
      begin
        bit pause;
        pause = k + 1 < recon.active_k;
        if (pause) begin
          lin_pause = 1;
          idle(2);
        end
        send(opc(OPC_SET_LIN) | 32'(k));
        wait_ready();
        if (pause) begin
          idle(1);
          lin_pause = 0;
        end
      end
    endtask

    // ------------------------------------------------------------ held windows
    // STATUS, READ of LIN_K, and VALIDATE of the active bank during a RUN show state that
    // moves with lin samples, stray responses and the walker. They are sent with the lin
    // stream paused (from three cycles before, as a record and the alarm follow their sample by
    // a cycle), res_ready held high, and every response held back by the target until the word
    // is on res; during a RUN only while the experiment waits for a response with enough of
    // its timeout left, so the walker stays in that wait until the word is out.
    // mode: HELD_IDLE no RUN in progress, HELD_RUN in a RUN's wait for a response, HELD_ANY
    // wherever the walker is (READ of LIN_K).
    task automatic held_command(logic [31:0] word, int mode);
      bit found;
      bit in_run;
      found  = 0;
      in_run = mode == HELD_RUN;
      if (mode == HELD_ANY) found = 1;
      else if (in_run) begin
        if (model.idle_now(vif.busy, sync.cycle + 1)) send(w_run(pick(2, 8), chance(30)));
        // Slow answers make the waits long enough.
        target.set_latency(8, 40);
        for (int i = 0; i < WINDOW_TRIES && !found; i++) begin
          if (vif.cmd_ready && model.exp_state == E_WAIT_Y && !vif.y_valid &&
              model.step_t + HOLD_MARGIN < TIMEOUT_CYC)
            found = 1;
          else next_cycle();
        end
      end else begin
        for (int i = 0; i < WINDOW_TRIES && !found; i++) begin
          if (vif.cmd_ready && model.idle_now(vif.busy, sync.cycle + 1)) found = 1;
          else next_cycle();
        end
      end
      if (!found) begin
        windows_missed++;
        return;
      end
      hold_responses = 1;
      lin_pause = 1;
      resstall_saved = monitor.resstall_percent;
      monitor.resstall_percent = 0;
      idle(3);
      if (in_run && model.exp_state != E_WAIT_Y)
        $fatal(1, "[cycle %0d] soak: the held response was accepted", sync.cycle);
      wait_ready();
      drive(word);
      wait_cmd_words();
      if (in_run && model.exp_state != E_WAIT_Y)
        $fatal(1, "[cycle %0d] soak: the experiment ended while its response was held", sync.cycle);
      hold_responses = 0;
      lin_pause = 0;
      monitor.resstall_percent = resstall_saved;
    endtask

    // ------------------------------------------------------------ peers, upsets, resets
    task automatic peers();
      case (pick(
          0, 9
      ))
        0, 1: target.set_latency(1, 1);
        2: target.set_latency(1, 4);
        3: target.set_latency(1, 20);
        4: target.set_latency(2, 60);
        5: target.set_latency(TIMEOUT_CYC - 6, TIMEOUT_CYC + 8);  // either side of the timeout
        6: target.set_latency(TIMEOUT_CYC + 1, TIMEOUT_CYC + 40);  // late: TIMEOUT, then stray
        7: target.mute_left = pick(1, 2);
        8: begin
          target.illegal_value = pick(0, NUM_RESP - 1);
          target.illegal_left  = pick(1, 3);
        end
        default: target.add_spurious(pick(0, NUM_RESP - 1), sync.cycle);
      endcase
      case (pick(
          0, 5
      ))
        0, 1, 2: target.xstall_percent = 0;
        3: target.xstall_percent = 20;
        4: target.xstall_percent = 60;
        default: target.xstall_percent = chance(20) ? 100 : 95;  // x_ready hung: TIMEOUT
      endcase
      case (pick(
          0, 4
      ))
        0, 1: monitor.resstall_percent = 0;
        2: monitor.resstall_percent = 30;
        3: monitor.resstall_percent = 70;
        default: monitor.resstall_percent = 95;
      endcase
      lin_rate = pick(0, 3) * 33;
    endtask

    // A new random transition table for the target (4 states; outputs in the y range, now and
    // then a transition that never answers).
    function void new_table();
      int next_tab[];
      int out_tab [];
      next_tab = new[4 * NUM_SYM];
      out_tab  = new[4 * NUM_SYM];
      foreach (next_tab[i]) begin
        next_tab[i] = pick(0, 3);
        out_tab[i]  = chance(2) ? -1 : pick(0, NUM_RESP - 1);
      end
      target.set_table(4, NUM_SYM, NUM_RESP, next_tab, out_tab);
    endfunction

    // One stored bit flipped. Only with no command in flight; in the active bank only with no
    // RUN in progress, as the walker reads it at cycles the pins do not show.
    task automatic upset();
      upset_t up;
      int roll;
      bit active_ok;
      for (int i = 0; i < WINDOW_TRIES; i++) begin
        if (vif.cmd_ready && sync.cycle > last_cmd_cycle + 3 && sb.pending(SRC_CMD) == 0) break;
        next_cycle();
      end
      if (!(vif.cmd_ready && sync.cycle > last_cmd_cycle + 3 && sb.pending(SRC_CMD) == 0)) begin
        windows_missed++;
        return;
      end
      active_ok = model.idle_now(vif.busy, sync.cycle + 1);
      up.bank = (active_ok && chance(60)) ? model.active : shadow();
      up.index = chance(80) ? used_node(up.bank) : pick(0, NODES - 1);
      up.slot = pick(0, NUM_RESP - 1);
      up.bit_index = 0;
      roll = pick(0, 10);
      case (roll)
        0: up.array = tb_common_pkg::UP_NODE_USED;
        1: up.array = tb_common_pkg::UP_NODE_SYNC;
        2: begin
          up.array = tb_common_pkg::UP_NODE_SYM;
          up.bit_index = pick(0, X_W - 1);
        end
        3: up.array = tb_common_pkg::UP_NODE_HDR_PAR;
        4: begin
          up.array = tb_common_pkg::UP_BRANCH_KIND;
          up.bit_index = pick(0, 1);
        end
        5: begin
          up.array = tb_common_pkg::UP_BRANCH_VALUE;
          up.bit_index = pick(0, VAL_W - 1);
        end
        6: up.array = tb_common_pkg::UP_BRANCH_PAR;
        7: begin
          up.array = tb_common_pkg::UP_SYM_WEIGHT;
          up.index = pick(0, NUM_SYM - 1);
          up.bit_index = pick(0, W_W - 1);
        end
        8: begin
          up.array = tb_common_pkg::UP_SYM_WEIGHT_PAR;
          up.index = pick(0, NUM_SYM - 1);
        end
        9: begin
          up.array = tb_common_pkg::UP_YALPHA;
          up.bit_index = pick(0, NUM_RESP - 1);
        end
        default: up.array = tb_common_pkg::UP_YALPHA_PAR;
      endcase
      keep_slots_unread(up);
      sync.upsets.push_back(up);
      model.upset(up);
      // Now and then the item's parity bit flips with it: two flips the parity cannot see, so a
      // tree that VALIDATE passed may hold an unused child, a child not above its parent or
      // another weight, and the walker must not rely on VALIDATE. A branch kind never becomes
      // 3, which the specification gives no meaning in storage.
      if (chance(35) && parity_partner(up)) begin
        sync.upsets.push_back(up);
        model.upset(up);
      end
      idle(2);
    endtask

    // Turns an upset (already applied) of an item's data bit into the upset of that item's
    // parity bit; 0 if it was a parity bit, if it left a branch kind of 3, or if it is a header
    // whose node has branch slots never written (a used node must have known slots).
    function bit parity_partner(ref upset_t up);
      case (up.array)
        tb_common_pkg::UP_NODE_USED, tb_common_pkg::UP_NODE_SYNC, tb_common_pkg::UP_NODE_SYM: begin
          for (int r = 0; r < NUM_RESP; r++)
          if (!model.branch_known[up.bank][up.index][r]) return 0;
          up.array = tb_common_pkg::UP_NODE_HDR_PAR;
        end
        tb_common_pkg::UP_BRANCH_KIND: begin
          if (model.branch_kind[up.bank][up.index][up.slot] == 2'd3) return 0;
          up.array = tb_common_pkg::UP_BRANCH_PAR;
        end
        tb_common_pkg::UP_BRANCH_VALUE: up.array = tb_common_pkg::UP_BRANCH_PAR;
        tb_common_pkg::UP_SYM_WEIGHT: up.array = tb_common_pkg::UP_SYM_WEIGHT_PAR;
        tb_common_pkg::UP_YALPHA: up.array = tb_common_pkg::UP_YALPHA_PAR;
        default: return 0;
      endcase
      up.bit_index = 0;
      return 1;
    endfunction

    // A branch slot's bits are known once written (they are not reset). A node with a slot
    // never written must not become used, or VALIDATE and the walker would read bits only the
    // random initial state decided: its used bit is left alone, its parity bit flipped instead.
    function void keep_slots_unread(ref upset_t up);
      if (up.array != tb_common_pkg::UP_NODE_USED || model.node_used[up.bank][up.index]) return;
      for (int r = 0; r < NUM_RESP; r++)
      if (!model.branch_known[up.bank][up.index][r]) begin
        up.array = tb_common_pkg::UP_NODE_HDR_PAR;
        return;
      end
    endfunction

    // A used node of the bank (the root if none is), for upsets that matter.
    function int used_node(int bank);
      int nodes[$];
      for (int n = 0; n < NODES; n++) if (model.node_used[bank][n]) nodes.push_back(n);
      return nodes.size() > 0 ? nodes[pick(0, nodes.size()-1)] : 0;
    endfunction

    // A tree in use changed behind VALIDATE's back by a flip its parity does not see (a used
    // child made unused, or a branch value changed), then a RUN on it.
    task automatic tamper();
      upset_t up;
      int node;
      bit found;
      found = 0;
      for (int i = 0; i < WINDOW_TRIES && !found; i++) begin
        found = vif.cmd_ready && sync.cycle > last_cmd_cycle + 3 && sb.pending(SRC_CMD) == 0 &&
            model.idle_now(vif.busy, sync.cycle + 1) && model.validated[model.active];
        if (!found) next_cycle();
      end
      if (!found) begin
        windows_missed++;
        return;
      end
      node = used_node(model.active);
      up.bank = model.active;
      up.index = node;
      up.slot = pick(0, NUM_RESP - 1);
      if (node != 0 && chance(50)) begin
        up.array = tb_common_pkg::UP_NODE_USED;
        up.bit_index = 0;
      end else begin
        up.array = tb_common_pkg::UP_BRANCH_VALUE;
        up.bit_index = pick(0, VAL_W - 1);
      end
      sync.upsets.push_back(up);
      model.upset(up);
      void'(parity_partner(up));
      sync.upsets.push_back(up);
      model.upset(up);
      idle(2);
      send(w_run(pick(2, 8), chance(30)));
    endtask

    // An upset into the active bank during a RUN, in an entry no experiment reads: the header
    // or a branch slot of a node other than the root that no branch slot names (whatever its
    // kind), or the weight of a symbol that no used, named or root node has. The walker's
    // outcome cannot depend on when it lands; a re-check or a READ then finds it.
    task automatic upset_unread();
      upset_t up;
      int b;
      int nodes[$];
      int syms[$];
      bit named[NODES];
      bit sym_read[NUM_SYM];
      if (!(vif.cmd_ready && sync.cycle > last_cmd_cycle + 3 && sb.pending(SRC_CMD) == 0)) return;
      b = model.active;
      foreach (named[n]) named[n] = (n == 0);
      foreach (sym_read[i]) sym_read[i] = 0;
      for (int n = 0; n < NODES; n++)
        for (int r = 0; r < NUM_RESP; r++) named[model.branch_value[b][n][r]] = 1;
      for (int n = 0; n < NODES; n++) begin
        if (model.node_used[b][n] || named[n]) sym_read[model.node_sym[b][n]] = 1;
        if (!named[n]) nodes.push_back(n);
      end
      foreach (sym_read[i]) if (!sym_read[i]) syms.push_back(i);
      up.bank = b;
      up.slot = pick(0, NUM_RESP - 1);
      up.bit_index = 0;
      // Since 2.0 every weight is checked at each experiment's start, also of a symbol no node
      // has: such an upset lands only while an experiment runs, before the next start.
      if (!(model.exp_state == E_WAIT_X || model.exp_state == E_WAIT_Y)) syms.delete();
      if (syms.size() > 0 && (nodes.size() == 0 || chance(30))) begin
        up.index = syms[pick(0, syms.size()-1)];
        if (chance(50)) begin
          up.array = tb_common_pkg::UP_SYM_WEIGHT;
          up.bit_index = pick(0, W_W - 1);
        end else up.array = tb_common_pkg::UP_SYM_WEIGHT_PAR;
      end else if (nodes.size() > 0) begin
        up.index = nodes[pick(0, nodes.size()-1)];
        case (pick(
            0, 5
        ))
          0: up.array = tb_common_pkg::UP_NODE_USED;
          1: up.array = tb_common_pkg::UP_NODE_SYNC;
          2: begin
            up.array = tb_common_pkg::UP_NODE_SYM;
            up.bit_index = pick(0, X_W - 1);
          end
          3: up.array = tb_common_pkg::UP_NODE_HDR_PAR;
          4: begin
            up.array = tb_common_pkg::UP_BRANCH_KIND;
            up.bit_index = pick(0, 1);
          end
          default: up.array = tb_common_pkg::UP_BRANCH_PAR;
        endcase
      end else return;
      keep_slots_unread(up);
      sync.upsets.push_back(up);
      model.upset(up);
      idle(2);
    endtask

    task automatic reset_pulse();
      vif.cmd_valid = 1'b0;
      vif.rst_n = 1'b0;
      hold_responses = 0;
      lin_pause = 0;
      idle(pick(1, 4));
      vif.rst_n = 1'b1;
      // The bank checker expects reset values in the cycle after reset: no upset in it.
      idle(2);
      resets_done++;
      used_nodes.delete();
    endtask

    // All three sources at once under back-pressure: a first LIN_MISMATCH held by res_ready
    // stalls, a RUN's verdicts and error words from cmd_rx, then a SET_LIN that must wait for
    // the held report before it commits.
    task automatic contention();
      resstall_saved = monitor.resstall_percent;
      if (recon.active_k < 2) begin
        send(opc(OPC_SET_LIN_ROW) | 32'h81);
        send(opc(OPC_SET_LIN_ROW) | (32'(1) << F_ROW_LSB) | 32'h22);
        set_lin(pick(2, K_MAX));
      end
      monitor.resstall_percent = 90;
      target.set_latency(1, 2);
      target.xstall_percent = 0;
      lin_rate = 100;
      lin_fault_next = 1;
      send(w_run(pick(2, 6), chance(30)));
      for (int i = pick(1, 4); i > 0; i--) send(w_ext(pick(7, 15), 0));
      set_lin(pick(2, K_MAX));
      monitor.resstall_percent = resstall_saved;
    endtask

    // ------------------------------------------------------------ the program
    task automatic step();
      int roll;
      roll = pick(0, 999);
      if (roll < 4) reset_pulse();
      else if (roll < 40) peers();
      else if (roll < 45) new_table();
      else if (roll < 110) begin
        // A tree in the shadow, validated and swapped in if it passes.
        write_tree(chance(25));
        if (chance(15)) upset();
        send(opc(OPC_VALIDATE));
        if (chance(85)) send_boundary(opc(OPC_SWAP));
        // A budget equal to the heaviest path (it runs to its end) or one below it.
        if (chance(30))
          send_boundary(opc(OPC_SET_BUDGET) | 32'(model.last_pass_weight - (chance(50) ? 0 : 1)));
      end else if (roll < 200) begin
        send(w_run(chance(85) ? pick(1, 6) : (chance(80) ? pick(7, 40) : pick(200, 255)), chance(35)
             ));
        // Now and then ABORT, SWAP, SET_BUDGET or CLEAR_FAIL in the cycle after the RUN word.
        if (chance(25)) boundary_command();
      end else if (roll < 420) random_command();
      else if (roll < 560) boundary_command();
      else if (roll < 570) upset();
      else if (roll < 580) tamper();
      else if (roll < 590) upset_unread();
      else if (roll < 620) held_command(opc(OPC_STATUS), HELD_IDLE);
      else if (roll < 640) held_command(opc(OPC_STATUS), HELD_RUN);
      else if (roll < 660) held_command(w_read(RD_LIN_K, 0, 0, 0, 0, 0), HELD_ANY);
      else if (roll < 670) held_command(opc(OPC_VALIDATE) | 32'(1), HELD_RUN);
      else if (roll < 700) begin
        // The rows that reconstruct the bench's linear block exactly, at k = 2..K_MAX.
        send(opc(OPC_SET_LIN_ROW) | 32'h81);
        send(opc(OPC_SET_LIN_ROW) | (32'(1) << F_ROW_LSB) | 32'h22);
        set_lin(pick(2, K_MAX));
      end else if (roll < 720) lin_fault_next = 1;
      else if (roll < 735) contention();
      else if (roll < 760) v2_command();
      else if (roll < 766) periodic_check();
      else idle(pick(1, 40));
    endtask

    task automatic run(longint unsigned cycles);
      new_table();
      // The bank checker expects reset values in the cycle after reset: no upset in it.
      idle(2);
      while (sync.cycle < cycles) step();
      // Drain: no RUN, every expected word seen, then a tail.
      hold_responses = 0;
      lin_pause = 0;
      monitor.resstall_percent = 0;
      target.xstall_percent = 0;
      send_boundary(opc(OPC_ABORT));
      for (int i = 0; i < WAIT_LIMIT && (sb.outstanding() != 0 || vif.busy || !vif.cmd_ready); i++)
        next_cycle();
      if (sb.outstanding() != 0 || vif.busy)
        $fatal(
            1,
            "[cycle %0d] soak: did not drain (%s, busy=%0d)",
            sync.cycle,
            sb.pending_str(),
            vif.busy
        );
      idle(300);
    endtask
  endclass

endpackage

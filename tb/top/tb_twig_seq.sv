// tb_twig_seq: top-level bench of twig_seq. A host plays a case file (+case=<file>) against the
// design, a Mealy target and a GF(2) linear block; monitors check every result word and pin.
// The parameters are the design's (overridden with -G for the other parameter sets).
module tb_twig_seq #(
    parameter int X_W = 2,
    parameter int Y_W = 2,
    parameter int NODES = 32,
    parameter int W_W = 4,
    parameter int M = 4,
    parameter int L = 2,
    parameter int K_MAX = 4,
    parameter int TIMEOUT_CYC = 256,
    parameter int LABEL_W = 5,
    parameter int RUN_W = 8
);
  import tb_common_pkg::*;
  import tb_scoreboard_pkg::*;
  import tb_res_order_pkg::*;
  import tb_target_pkg::*;
  import tb_lin_block_pkg::*;
  import tb_lin_recon_pkg::*;
  import tb_res_monitor_pkg::*;
  import tb_irq_check_pkg::*;
  import tb_port_checker_pkg::*;
  import tb_host_pkg::*;

  localparam int CLK_HALF_PERIOD = 10;  // time units; the bench counts cycles, not time
  localparam int RESET_CYCLES = 4;
  // Cycle watchdog of a whole case: 3,000,000 cycles for everything but its TIMEOUTs, plus, for a
  // case that names them (+timeouts=N in tests.txt), TIMEOUT_CYC+2 cycles for each of the N
  // TIMEOUT verdicts it meets, the time the spec gives a step that times out, so the figure
  // follows the parameter set. +max_cycles=N replaces the whole figure.
  localparam longint unsigned DEFAULT_MAX_CYCLES = 3_000_000;

  logic clk;
  longint unsigned cycle;
  longint unsigned max_cycles;
  longint unsigned case_timeouts;
  bit trace;  // +trace: one line per cycle with every pin

  tb_twig_seq_if pins (.clk(clk));

  logic [X_W-1:0] dut_x_data;
  logic [  L-1:0] dut_lin_rec_u;

  // The pins are sized for the widest parameters: the design's outputs are zero-extended.
  assign pins.x_data = X_W_MAX'(dut_x_data);
  assign pins.lin_rec_u = L_MAX'(dut_lin_rec_u);

  twig_seq #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .M(M),
      .L(L),
      .K_MAX(K_MAX),
      .TIMEOUT_CYC(TIMEOUT_CYC),
      .LABEL_W(LABEL_W),
      .RUN_W(RUN_W)
  ) dut (
      .clk(clk),
      .rst_n(pins.rst_n),
      .cmd_valid(pins.cmd_valid),
      .cmd_ready(pins.cmd_ready),
      .cmd_data(pins.cmd_data),
      .res_valid(pins.res_valid),
      .res_ready(pins.res_ready),
      .res_data(pins.res_data),
      .x_valid(pins.x_valid),
      .x_ready(pins.x_ready),
      .x_data(dut_x_data),
      .y_valid(pins.y_valid),
      .y_ready(pins.y_ready),
      .y_data(pins.y_data[Y_W-1:0]),
      .lin_valid(pins.lin_valid),
      .lin_u(pins.lin_u[L-1:0]),
      .lin_y(pins.lin_y[M-1:0]),
      .lin_rec_valid(pins.lin_rec_valid),
      .lin_rec_u(dut_lin_rec_u),
      .lin_rec_checked(pins.lin_rec_checked),
      .lin_rec_mismatch(pins.lin_rec_mismatch),
      .lin_alarm(pins.lin_alarm),
      .busy(pins.busy),
      .fail(pins.fail),
      .irq(pins.irq)
  );

  assign pins.cmd_word_valid = dut.cmd_words.valid;
  assign pins.cmd_word_ready = dut.cmd_words.ready;
  assign pins.cmd_word_data = dut.cmd_words.data;
  assign pins.walk_valid = dut.walk_words.valid;
  assign pins.walk_ready = dut.walk_words.ready;
  assign pins.walk_data = dut.walk_words.data;
  assign pins.lin_word_valid = dut.lin_words.valid;
  assign pins.lin_word_ready = dut.lin_words.ready;
  assign pins.lin_word_data = dut.lin_words.data;

  tb_sync sync;
  tb_scoreboard sb;
  tb_target target;
  tb_lin_block lin;
  tb_lin_recon recon;
  tb_res_monitor monitor;
  tb_res_order order;
  tb_port_checker port_chk;
  tb_irq_check irq_chk;
  tb_host host;

  // Single-bit upsets of tree_bank's storage, deposited in the middle of a cycle (between
  // edges) by hierarchical reference: test stimulus, the design has no switch for it.
  always @(negedge clk) begin
    if (sync != null)
      while (sync.upsets.size() > 0) begin
        automatic upset_t upset = sync.upsets.pop_front();
        automatic int bank = upset.bank;
        automatic int node = upset.index;
        automatic int slot = upset.slot;
        automatic int bit_index = upset.bit_index;
        case (upset.array)
          UP_NODE_USED:
          dut.u_tree_bank.node_used[bank][node] = ~dut.u_tree_bank.node_used[bank][node];
          UP_NODE_SYNC:
          dut.u_tree_bank.node_sync[bank][node] = ~dut.u_tree_bank.node_sync[bank][node];
          UP_NODE_SYM:
          dut.u_tree_bank.node_sym[bank][node][bit_index] =
              ~dut.u_tree_bank.node_sym[bank][node][bit_index];
          UP_NODE_HDR_PAR:
          dut.u_tree_bank.node_hdr_par[bank][node] = ~dut.u_tree_bank.node_hdr_par[bank][node];
          UP_BRANCH_KIND:
          dut.u_tree_bank.branch_kind[bank][node][slot][bit_index] =
              ~dut.u_tree_bank.branch_kind[bank][node][slot][bit_index];
          UP_BRANCH_VALUE:
          dut.u_tree_bank.branch_value[bank][node][slot][bit_index] =
              ~dut.u_tree_bank.branch_value[bank][node][slot][bit_index];
          UP_BRANCH_PAR:
          dut.u_tree_bank.branch_par[bank][node][slot] =
              ~dut.u_tree_bank.branch_par[bank][node][slot];
          UP_SYM_WEIGHT:
          dut.u_tree_bank.sym_weight[bank][node][bit_index] =
              ~dut.u_tree_bank.sym_weight[bank][node][bit_index];
          UP_SYM_WEIGHT_PAR:
          dut.u_tree_bank.sym_weight_par[bank][node] = ~dut.u_tree_bank.sym_weight_par[bank][node];
          UP_YALPHA:
          dut.u_tree_bank.yalpha[bank][bit_index] = ~dut.u_tree_bank.yalpha[bank][bit_index];
          UP_W_CAND_VALUE:
          dut.u_walker.cand_value[slot][bit_index] = ~dut.u_walker.cand_value[slot][bit_index];
          UP_W_WCOPY: dut.u_walker.wcopy[node][bit_index] = ~dut.u_walker.wcopy[node][bit_index];
          UP_W_YCOPY: dut.u_walker.ycopy[bit_index] = ~dut.u_walker.ycopy[bit_index];
          default: dut.u_tree_bank.yalpha_par[bank] = ~dut.u_tree_bank.yalpha_par[bank];
        endcase
        // The bank checker excuses a storage change in a cycle that counts an upset; the walker
        // checker likewise a change of a candidate or a copy that is no load.
        if (upset.array < UP_W_CAND_VALUE) dut.u_tree_bank.u_tree_bank_chk.upset_count++;
        else if (upset.array == UP_W_CAND_VALUE) dut.u_walker.u_walker_chk.cand_upset_count++;
        else dut.u_walker.u_walker_chk.copy_upset_count++;
        $display("[cycle %0d] upset: %s bank %0d index %0d slot %0d bit %0d flipped", cycle + 1,
                 upset_name(upset.array), bank, node, slot, bit_index);
      end
  end

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_PERIOD) clk = ~clk;
  end

  function automatic pins_t sample_pins();
    pins_t sample;
    sample.rst_n = pins.rst_n;
    sample.cmd_valid = pins.cmd_valid;
    sample.cmd_ready = pins.cmd_ready;
    sample.cmd_data = pins.cmd_data;
    sample.res_valid = pins.res_valid;
    sample.res_ready = pins.res_ready;
    sample.res_data = pins.res_data;
    sample.x_valid = pins.x_valid;
    sample.x_ready = pins.x_ready;
    sample.x_data = pins.x_data;
    sample.y_valid = pins.y_valid;
    sample.y_ready = pins.y_ready;
    sample.y_data = pins.y_data;
    sample.lin_valid = pins.lin_valid;
    sample.lin_u = pins.lin_u;
    sample.lin_y = pins.lin_y;
    sample.lin_rec_valid = pins.lin_rec_valid;
    sample.lin_rec_u = pins.lin_rec_u;
    sample.lin_rec_checked = pins.lin_rec_checked;
    sample.lin_rec_mismatch = pins.lin_rec_mismatch;
    sample.lin_alarm = pins.lin_alarm;
    sample.busy = pins.busy;
    sample.fail = pins.fail;
    sample.irq = pins.irq;
    sample.cmd_word_valid = pins.cmd_word_valid;
    sample.cmd_word_ready = pins.cmd_word_ready;
    sample.cmd_word_data = pins.cmd_word_data;
    sample.walk_valid = pins.walk_valid;
    sample.walk_ready = pins.walk_ready;
    sample.walk_data = pins.walk_data;
    sample.lin_word_valid = pins.lin_word_valid;
    sample.lin_word_ready = pins.lin_word_ready;
    sample.lin_word_data = pins.lin_word_data;
    return sample;
  endfunction

  // Every rising edge: the monitors see the cycle that just ended (values before the edge),
  // the peers compute what they drive in the next cycle, then the host may act.
  task automatic cycle_loop();
    pins_t sample;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > max_cycles)
        $fatal(
            1, "watchdog: %0d cycles without the case finishing (%s)", max_cycles, sb.pending_str()
        );
      sample = sample_pins();
      if (trace)
        $display(
            "[cycle %0d] rst_n=%0d cmd %0d%0d %08h x %0d%0d %0d y %0d%0d %0d busy=%0d fail=%0d irq=%0d src %0d%0d %0d%0d %0d%0d res %0d%0d %08h lin %0d rec %0d%0d%0d alarm=%0d",
            cycle,
            sample.rst_n,
            sample.cmd_valid,
            sample.cmd_ready,
            sample.cmd_data,
            sample.x_valid,
            sample.x_ready,
            sample.x_data,
            sample.y_valid,
            sample.y_ready,
            sample.y_data,
            sample.busy,
            sample.fail,
            sample.irq,
            sample.cmd_word_valid,
            sample.cmd_word_ready,
            sample.walk_valid,
            sample.walk_ready,
            sample.lin_word_valid,
            sample.lin_word_ready,
            sample.res_valid,
            sample.res_ready,
            sample.res_data,
            sample.lin_valid,
            sample.lin_rec_valid,
            sample.lin_rec_checked,
            sample.lin_rec_mismatch,
            sample.lin_alarm
        );
      port_chk.tick(sample, cycle);
      while (port_chk.ends.size() > 0) irq_chk.ends.push_back(port_chk.ends.pop_front());
      while (port_chk.run_done_cycles.size() > 0)
      irq_chk.run_dones.push_back(port_chk.run_done_cycles.pop_front());
      irq_chk.tick(sample, cycle);
      target.tick(sample, cycle);
      monitor.tick(sample, cycle);
      order.tick(sample, cycle);
      recon.tick(sample, cycle);
      pins.x_ready <= target.x_ready_next;
      pins.y_valid <= target.y_valid_next;
      pins.y_data <= target.y_data_next;
      pins.res_ready <= monitor.res_ready_next;
      sync.cycle = cycle;
      sync.pins  = sample;
      ->sync.tick;
    end
  endtask

  initial begin
    string case_path;
    if (!$value$plusargs("case=%s", case_path)) $fatal(1, "no +case=<file> given");
    if (!$value$plusargs("timeouts=%d", case_timeouts)) case_timeouts = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles))
      max_cycles = DEFAULT_MAX_CYCLES + case_timeouts * longint'(TIMEOUT_CYC + 2);
    trace = $test$plusargs("trace");
    set_cfg(X_W, Y_W, NODES, W_W, M, L, K_MAX, TIMEOUT_CYC, LABEL_W, RUN_W);
    $display(
        "bench: X_W=%0d Y_W=%0d NODES=%0d W_W=%0d M=%0d L=%0d K_MAX=%0d TIMEOUT_CYC=%0d LABEL_W=%0d RUN_W=%0d",
        X_W, Y_W, NODES, W_W, M, L, K_MAX, TIMEOUT_CYC, LABEL_W, RUN_W);
    cycle = 0;
    sync = new();
    sb = new();
    target = new();
    lin = new();
    recon = new(sb);
    monitor = new(sb, target);
    order = new();
    port_chk = new();
    irq_chk = new();
    host = new(pins, sync, sb, target, lin, recon, monitor, order, port_chk);
    host.irq_chk = irq_chk;

    pins.rst_n = 1'b0;
    pins.cmd_valid = 1'b0;
    pins.cmd_data = '0;
    pins.res_ready = 1'b1;
    pins.x_ready = 1'b1;
    pins.y_valid = 1'b0;
    pins.y_data = '0;
    pins.lin_valid = 1'b0;
    pins.lin_u = '0;
    pins.lin_y = '0;
    fork
      cycle_loop();
    join_none

    // Reset from the random initial state, then play the case.
    repeat (RESET_CYCLES) host.next_cycle();
    pins.rst_n <= 1'b1;
    host.run_case(case_path);

    host.report();
    port_chk.report();
    irq_chk.report();
    monitor.report();
    recon.report();
    order.report();
    $display("bench: %0d commands sent, %0d result words checked, %0d dropped by reset, %0d cycles",
             host.commands_sent, sb.checked_words, sb.dropped_words, cycle);
    port_chk.final_check();
    order.final_check();
    $display("TEST PASSED %s", host.case_name);
    $finish;
  end

endmodule

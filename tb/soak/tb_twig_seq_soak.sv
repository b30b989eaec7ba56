// tb_twig_seq_soak: constrained-random command soak of twig_seq at its default parameters. The
// soak host drives a random stream of every command against a Mealy target and a linear block;
// the soak model and the top-level bench's monitors check every result word and pin.
module tb_twig_seq_soak;
  import twig_seq_pkg::*;
  import tb_common_pkg::pins_t;
  import tb_common_pkg::upset_t;
  import tb_common_pkg::set_cfg;
  import tb_scoreboard_pkg::*;
  import tb_res_order_pkg::*;
  import tb_target_pkg::*;
  import tb_lin_block_pkg::*;
  import tb_lin_recon_pkg::*;
  import tb_res_monitor_pkg::*;
  import tb_irq_check_pkg::*;
  import tb_port_checker_pkg::*;
  import tb_soak_model_pkg::*;
  import tb_soak_host_pkg::*;

  localparam int CLK_HALF_PERIOD = 10;  // time units; the bench counts cycles, not time
  localparam int RESET_CYCLES = 4;
  localparam longint unsigned DEFAULT_CYCLES = 300_000;
  // The watchdog allows the drain after the last cycle of stimulus.
  localparam longint unsigned DRAIN_CYCLES = 200_000;

  logic clk;
  longint unsigned cycle;
  longint unsigned soak_cycles;
  bit trace;  // +trace: one line per cycle with the main pins

  tb_twig_seq_if pins (.clk(clk));

  logic [X_W-1:0] dut_x_data;
  logic [  L-1:0] dut_lin_rec_u;

  // The bench's pins are sized for the widest parameters: the design's outputs are extended.
  assign pins.x_data = tb_common_pkg::X_W_MAX'(dut_x_data);
  assign pins.lin_rec_u = tb_common_pkg::L_MAX'(dut_lin_rec_u);

  twig_seq dut (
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

  // Probes of the three word streams into res_tx, for the round-robin order model only.
  assign pins.cmd_word_valid = dut.cmd_words.valid;
  assign pins.cmd_word_ready = dut.cmd_words.ready;
  assign pins.cmd_word_data = dut.cmd_words.data;
  assign pins.walk_valid = dut.walk_words.valid;
  assign pins.walk_ready = dut.walk_words.ready;
  assign pins.walk_data = dut.walk_words.data;
  assign pins.lin_word_valid = dut.lin_words.valid;
  assign pins.lin_word_ready = dut.lin_words.ready;
  assign pins.lin_word_data = dut.lin_words.data;

  tb_soak_sync sync;
  tb_scoreboard sb;
  tb_target target;
  tb_lin_block lin;
  tb_lin_recon recon;
  tb_res_monitor monitor;
  tb_res_order order;
  tb_port_checker port_chk;
  tb_irq_check irq_chk;
  tb_soak_model model;
  tb_soak_host host;

  // Single-bit upsets of tree_bank's storage, deposited in the middle of a cycle by
  // hierarchical reference: test stimulus, the design has no switch for it.
  always @(negedge clk) begin
    if (sync != null)
      while (sync.upsets.size() > 0) begin
        automatic upset_t upset = sync.upsets.pop_front();
        automatic int bank = upset.bank;
        automatic int node = upset.index;
        automatic int slot = upset.slot;
        automatic int bit_index = upset.bit_index;
        case (upset.array)
          tb_common_pkg::UP_NODE_USED:
          dut.u_tree_bank.node_used[bank][node] = ~dut.u_tree_bank.node_used[bank][node];
          tb_common_pkg::UP_NODE_SYNC:
          dut.u_tree_bank.node_sync[bank][node] = ~dut.u_tree_bank.node_sync[bank][node];
          tb_common_pkg::UP_NODE_SYM:
          dut.u_tree_bank.node_sym[bank][node][bit_index] =
              ~dut.u_tree_bank.node_sym[bank][node][bit_index];
          tb_common_pkg::UP_NODE_HDR_PAR:
          dut.u_tree_bank.node_hdr_par[bank][node] = ~dut.u_tree_bank.node_hdr_par[bank][node];
          tb_common_pkg::UP_BRANCH_KIND:
          dut.u_tree_bank.branch_kind[bank][node][slot][bit_index] =
              ~dut.u_tree_bank.branch_kind[bank][node][slot][bit_index];
          tb_common_pkg::UP_BRANCH_VALUE:
          dut.u_tree_bank.branch_value[bank][node][slot][bit_index] =
              ~dut.u_tree_bank.branch_value[bank][node][slot][bit_index];
          tb_common_pkg::UP_BRANCH_PAR:
          dut.u_tree_bank.branch_par[bank][node][slot] =
              ~dut.u_tree_bank.branch_par[bank][node][slot];
          tb_common_pkg::UP_SYM_WEIGHT:
          dut.u_tree_bank.sym_weight[bank][node][bit_index] =
              ~dut.u_tree_bank.sym_weight[bank][node][bit_index];
          tb_common_pkg::UP_SYM_WEIGHT_PAR:
          dut.u_tree_bank.sym_weight_par[bank][node] = ~dut.u_tree_bank.sym_weight_par[bank][node];
          tb_common_pkg::UP_YALPHA:
          dut.u_tree_bank.yalpha[bank][bit_index] = ~dut.u_tree_bank.yalpha[bank][bit_index];
          default: dut.u_tree_bank.yalpha_par[bank] = ~dut.u_tree_bank.yalpha_par[bank];
        endcase
        // The bank checker excuses a storage change in a cycle that counts an upset.
        dut.u_tree_bank.u_tree_bank_chk.upset_count++;
        if (trace)
          $display(
              "[cycle %0d] upset: %s bank %0d index %0d slot %0d bit %0d",
              cycle + 1,
              tb_common_pkg::upset_name(
                  upset.array
              ),
              bank,
              node,
              slot,
              bit_index
          );
      end
  end

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_PERIOD) clk = ~clk;
  end

  function automatic pins_t sample_pins();
    pins_t sample;
    sample.rst_n = pins.rst_n;
    sample.irq = pins.irq;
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

  // The next lin sample: the linear block's outputs for a random input, now and then with
  // flipped outputs (a real mismatch when the record is checked).
  task automatic drive_lin();
    logic [L-1:0] u;
    logic [M-1:0] y;
    if (host.lin_pause || !tb_soak_host::chance(host.lin_rate)) begin
      pins.lin_valid <= 1'b0;
      pins.lin_u <= $urandom;
      pins.lin_y <= $urandom;
      return;
    end
    u = L'($urandom);
    y = M'(lin.output_for(tb_common_pkg::L_MAX'(u)));
    if (host.lin_fault_next) begin
      y ^= M'($urandom_range((1 << M) - 1, 1));
      host.lin_fault_next = 0;
    end
    lin.advance(tb_common_pkg::L_MAX'(u));
    pins.lin_valid <= 1'b1;
    pins.lin_u <= tb_common_pkg::L_MAX'(u);
    pins.lin_y <= tb_common_pkg::M_MAX'(y);
  endtask

  // Every rising edge: the monitors and the model see the cycle that just ended, the peers
  // compute what they drive in the next cycle, then the host may act.
  task automatic cycle_loop();
    pins_t sample;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > soak_cycles + DRAIN_CYCLES)
        $fatal(1, "watchdog: %0d cycles without the soak finishing (%s)", cycle, sb.pending_str());
      sample = sample_pins();
      if (trace)
        $display(
            "[cycle %0d] rst_n=%0d cmd %0d%0d %08h x %0d%0d %0d y %0d%0d %0d busy=%0d fail=%0d res %0d%0d %08h lin %0d rec %0d%0d%0d alarm=%0d",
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
      // A held response stays back until the host lets it go.
      if (host.hold_responses)
        foreach (target.responses[i])
        if (target.responses[i].due <= cycle + 1) target.responses[i].due = cycle + 2;
      target.tick(sample, cycle);
      monitor.tick(sample, cycle);
      order.tick(sample, cycle);
      recon.tick(sample, cycle);
      model.tick(sample, cycle);
      drive_lin();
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
    if (!$value$plusargs("cycles=%d", soak_cycles)) soak_cycles = DEFAULT_CYCLES;
    trace = $test$plusargs("trace");
    set_cfg(X_W, Y_W, NODES, W_W, M, L, K_MAX, TIMEOUT_CYC, LABEL_W, RUN_W);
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
    model = new(sb, recon);
    host = new(pins, sync, sb, target, recon, monitor, model);
    host.irq_chk = irq_chk;

    // The linear block: y1 = u1, y2 = s, s(t+1) = s(t) + u2, so rows y1(0) ^ y4(1) and
    // y2(0) ^ y2(1) reconstruct u at any k from 2 to K_MAX.
    lin.define(1, M, L);
    lin.add_row("A", "1");
    lin.add_row("B", "01");
    lin.add_row("C", "0");
    lin.add_row("C", "1");
    lin.add_row("C", "0");
    lin.add_row("C", "0");
    lin.add_row("D", "10");
    lin.add_row("D", "00");
    lin.add_row("D", "00");
    lin.add_row("D", "00");
    lin.check_complete();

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

    // Reset from the random initial state, then the random stream.
    repeat (RESET_CYCLES) host.next_cycle();
    pins.rst_n = 1'b1;
    host.run(soak_cycles);

    port_chk.report();
    irq_chk.report();
    recon.report();
    order.report();
    model.report();
    $display(
        "soak: %0d commands sent, %0d result words checked, %0d dropped by reset, %0d resets, %0d windows not found, %0d cycles",
        host.commands_sent, sb.checked_words, sb.dropped_words, host.resets_done,
        host.windows_missed, cycle);
    port_chk.final_check();
    order.final_check();
    model.final_check();
    // The cross-source order and the commit wait must have been exercised too.
    if (order.grants_by_requests[7] == 0 || recon.commit_waits == 0)
      $fatal(
          1,
          "soak: not reached: %0d grants with all three sources requesting, %0d cycles of commit wait",
          order.grants_by_requests[7],
          recon.commit_waits
      );
    $display("TEST PASSED soak");
    $finish;
  end

endmodule

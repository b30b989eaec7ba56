// tb_twig_seq: top-level bench of twig_seq. A host plays a case file (+case=<file>) against the
// design, a Mealy target and a GF(2) linear block; monitors check every result word and pin.
module tb_twig_seq;
  import tb_common_pkg::*;
  import tb_scoreboard_pkg::*;
  import tb_target_pkg::*;
  import tb_lin_block_pkg::*;
  import tb_lin_recon_pkg::*;
  import tb_res_monitor_pkg::*;
  import tb_port_checker_pkg::*;
  import tb_host_pkg::*;

  localparam int CLK_HALF_PERIOD = 10;  // time units; the bench counts cycles, not time
  localparam int RESET_CYCLES = 4;
  localparam longint unsigned DEFAULT_MAX_CYCLES = 3_000_000;

  logic clk;
  longint unsigned cycle;
  longint unsigned max_cycles;
  bit trace;  // +trace: one line per cycle with every pin

  tb_twig_seq_if #(
      .X_W(X_W),
      .Y_W(Y_W),
      .M  (M),
      .L  (L)
  ) pins (
      .clk(clk)
  );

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
      .x_data(pins.x_data),
      .y_valid(pins.y_valid),
      .y_ready(pins.y_ready),
      .y_data(pins.y_data),
      .lin_valid(pins.lin_valid),
      .lin_u(pins.lin_u),
      .lin_y(pins.lin_y),
      .lin_rec_valid(pins.lin_rec_valid),
      .lin_rec_u(pins.lin_rec_u),
      .lin_rec_checked(pins.lin_rec_checked),
      .lin_rec_mismatch(pins.lin_rec_mismatch),
      .lin_alarm(pins.lin_alarm),
      .busy(pins.busy)
  );

  assign pins.walk_valid = dut.walk_words.valid;
  assign pins.walk_ready = dut.walk_words.ready;
  assign pins.walk_data = dut.walk_words.data;
  assign pins.lin_word_valid = dut.lin_words.valid;
  assign pins.lin_word_ready = dut.lin_words.ready;

  tb_sync sync;
  tb_scoreboard sb;
  tb_target target;
  tb_lin_block lin;
  tb_lin_recon recon;
  tb_res_monitor monitor;
  tb_port_checker port_chk;
  tb_host host;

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
    sample.walk_valid = pins.walk_valid;
    sample.walk_ready = pins.walk_ready;
    sample.walk_data = pins.walk_data;
    sample.lin_word_valid = pins.lin_word_valid;
    sample.lin_word_ready = pins.lin_word_ready;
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
            "[cycle %0d] rst_n=%0d cmd %0d%0d %08h x %0d%0d %0d y %0d%0d %0d busy=%0d walk %0d%0d res %0d%0d %08h lin %0d rec %0d%0d%0d alarm=%0d",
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
            sample.walk_valid,
            sample.walk_ready,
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
      target.tick(sample, cycle);
      monitor.tick(sample, cycle);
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
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = DEFAULT_MAX_CYCLES;
    trace = $test$plusargs("trace");
    cycle = 0;
    sync = new();
    sb = new();
    target = new();
    lin = new();
    recon = new(sb);
    monitor = new(sb, target);
    port_chk = new();
    host = new(pins, sync, sb, target, lin, recon, monitor, port_chk);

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

    port_chk.report();
    monitor.report();
    recon.report();
    $display("bench: %0d commands sent, %0d result words checked, %0d dropped by reset, %0d cycles",
             host.commands_sent, sb.checked_words, sb.dropped_words, cycle);
    port_chk.final_check();
    $display("TEST PASSED %s", host.case_name);
    $finish;
  end

endmodule

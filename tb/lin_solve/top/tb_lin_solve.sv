// tb_lin_solve: top-level bench of lin_solve. A host plays a case file (+case=<file>) against the
// design and a GF(2) linear block on its tap; the monitor checks every result word and pin rule.
// Built once per parameter set with -G; the case file must be written for the same set.
module tb_lin_solve #(
    parameter int N = 8,
    parameter int M = 4,
    parameter int L = 2,
    parameter int T_MAX = 16,
    parameter int CAPTURE_TIMEOUT = 1024
);
  import tb_ls_common_pkg::*;
  import tb_ls_block_pkg::*;
  import tb_ls_monitor_pkg::*;
  import tb_ls_host_pkg::*;

  localparam int CLK_HALF_PERIOD = 10;  // time units; the bench counts cycles, not time
  localparam int RESET_CYCLES = 4;
  localparam longint DEFAULT_MAX_CYCLES = 2_000_000;

  logic clk;
  logic rst_n;
  logic cmd_valid;
  logic cmd_ready;
  logic [31:0] cmd_data;
  logic res_valid;
  logic res_ready;
  logic [31:0] res_data;
  logic lin_valid;
  logic [L-1:0] lin_u;
  logic [M-1:0] lin_y;
  logic busy;

  lin_solve #(
      .N(N),
      .M(M),
      .L(L),
      .T_MAX(T_MAX),
      .CAPTURE_TIMEOUT(CAPTURE_TIMEOUT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd_data(cmd_data),
      .res_valid(res_valid),
      .res_ready(res_ready),
      .res_data(res_data),
      .lin_valid(lin_valid),
      .lin_u(lin_u),
      .lin_y(lin_y),
      .busy(busy)
  );

  longint cycle;
  longint max_cycles;
  bit trace;  // +trace: every pin every cycle

  tb_ls_sync sync;
  tb_ls_drive drive;
  tb_ls_monitor monitor;
  tb_ls_host host;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_PERIOD) clk = ~clk;
  end

  function automatic pins_t sample_pins();
    pins_t sample;
    sample.rst_n = rst_n;
    sample.cmd_valid = cmd_valid;
    sample.cmd_ready = cmd_ready;
    sample.cmd_data = cmd_data;
    sample.res_valid = res_valid;
    sample.res_ready = res_ready;
    sample.res_data = res_data;
    sample.lin_valid = lin_valid;
    sample.lin_u = TAP_W'(lin_u);
    sample.lin_y = TAP_W'(lin_y);
    sample.busy = busy;
    return sample;
  endfunction

  // Every rising edge: the monitor sees the cycle that just ended, the host and the tap stream
  // decide the next one, and one time unit later the pins take what they decided.
  task automatic cycle_loop();
    pins_t sample;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > max_cycles)
        $fatal(
            1,
            "watchdog: %0d cycles without the case finishing (%s)",
            max_cycles,
            monitor.pending_str()
        );
      sample = sample_pins();
      if (trace)
        $display(
            "[cycle %0d] rst_n=%0d cmd %0d%0d %08h res %0d%0d %08h lin %0d %02h %02h busy=%0d",
            cycle,
            sample.rst_n,
            sample.cmd_valid,
            sample.cmd_ready,
            sample.cmd_data,
            sample.res_valid,
            sample.res_ready,
            sample.res_data,
            sample.lin_valid,
            sample.lin_u,
            sample.lin_y,
            sample.busy
        );
      monitor.tick(sample, cycle);
      sync.cycle = cycle;
      sync.pins  = sample;
      ->sync.tick;
      #1;
      rst_n = drive.rst_n;
      cmd_valid = drive.cmd_valid;
      cmd_data = drive.cmd_data;
      res_ready = drive.res_ready;
      lin_valid = drive.lin_valid;
      lin_u = L'(drive.lin_u);
      lin_y = M'(drive.lin_y);
    end
  endtask

  initial begin
    string case_path;
    if (!$value$plusargs("case=%s", case_path)) $fatal(1, "no +case=<file> given");
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = DEFAULT_MAX_CYCLES;
    trace = $test$plusargs("trace");
    cycle = 0;
    sync = new();
    drive = new();
    drive.rst_n = 0;
    drive.cmd_valid = 0;
    drive.cmd_data = '0;
    drive.cmd_kind = "n";
    drive.res_ready = 1;
    drive.lin_valid = 0;
    drive.lin_u = '0;
    drive.lin_y = '0;
    monitor = new(drive);
    host = new(sync, drive, monitor, N, M, L, T_MAX, CAPTURE_TIMEOUT);
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cmd_data = '0;
    res_ready = 1'b1;
    lin_valid = 1'b0;
    lin_u = '0;
    lin_y = '0;
    fork
      cycle_loop();
    join_none

    // Reset from the random initial state, then play the case.
    repeat (RESET_CYCLES) host.next_cycle();
    drive.rst_n = 1;
    host.run_case(case_path);

    monitor.report();
    $display(
        "bench: %0d commands, %0d tap samples, %0d result words checked, %0d dropped by %0d resets, %0d cycles",
        host.commands_sent, host.samples_driven, monitor.checked_words, monitor.dropped_words,
        monitor.resets, cycle);
    $display("TEST PASSED %s", host.case_name);
    $finish;
  end

endmodule

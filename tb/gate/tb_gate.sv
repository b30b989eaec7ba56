// tb_gate: plain top-level bench for the synthesized netlist (and the RTL) in Icarus. Plays a
// vector file from tb/gate/gen_vectors.py: commands, expected result words and lin_chk samples
// with their expected records, all from the Python model. Passes only if every expected word and
// record arrives, none other, and no control output is ever unknown after reset.
`timescale 1ns / 1ps
module tb_gate;

  localparam int CLK_HALF_NS = 10;  // 50 MHz
  localparam int MAX_ENTRIES = 256;
  localparam int WAIT_LIMIT_CYCLES = 5000;
  localparam int RUN_LIMIT_CYCLES = 50000;
  // Words seen on res after the last expected one, before a wait ends.
  localparam int QUIET_CYCLES = 40;

  // ---------------------------------------------------------------- ports
  // The bench drives every input from time 0; the design starts from X.
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg cmd_valid = 1'b0;
  reg [31:0] cmd_data = 32'd0;
  reg res_ready = 1'b0;
  reg x_ready = 1'b0;
  reg y_valid = 1'b0;
  reg [1:0] y_data = 2'd0;
  reg lin_valid = 1'b0;
  reg [1:0] lin_u = 2'd0;
  reg [3:0] lin_y = 4'd0;
  wire cmd_ready;
  wire res_valid;
  wire [31:0] res_data;
  wire x_valid;
  wire [1:0] x_data;
  wire y_ready;
  wire lin_rec_valid;
  wire [1:0] lin_rec_u;
  wire lin_rec_checked;
  wire lin_rec_mismatch;
  wire lin_alarm;
  wire busy;
  wire irq;
`ifdef TB_HAS_FAIL
  wire fail;
`else
  wire fail = 1'b0;  // the top level has no fail output yet
`endif

  twig_seq dut (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd_data(cmd_data),
      .res_valid(res_valid),
      .res_ready(res_ready),
      .res_data(res_data),
      .x_valid(x_valid),
      .x_ready(x_ready),
      .x_data(x_data),
      .y_valid(y_valid),
      .y_ready(y_ready),
      .y_data(y_data),
      .lin_valid(lin_valid),
      .lin_u(lin_u),
      .lin_y(lin_y),
      .lin_rec_valid(lin_rec_valid),
      .lin_rec_u(lin_rec_u),
      .lin_rec_checked(lin_rec_checked),
      .lin_rec_mismatch(lin_rec_mismatch),
      .lin_alarm(lin_alarm),
`ifdef TB_HAS_FAIL
      .fail(fail),
`endif
      .busy(busy),
      .irq(irq)
  );

  // Every control output; each must be known in every cycle out of reset. A new control output
  // goes into this list and into the port list above.
  wire [10:0] control_outputs = {
    cmd_ready,
    res_valid,
    x_valid,
    y_ready,
    busy,
    lin_rec_valid,
    lin_rec_checked,
    lin_rec_mismatch,
    lin_alarm,
    fail,
    irq
  };

  always #CLK_HALF_NS clk = ~clk;

  // ---------------------------------------------------------------- bookkeeping
  integer errors = 0;
  integer cycle = 0;
  reg checking = 1'b0;  // set once reset has been released
  reg [31:0] expected_res[0:MAX_ENTRIES-1];
  integer res_expected = 0;
  integer res_taken = 0;
  // Expected lin_chk record: {alarm, rebuilt u[1:0], mismatch, checked}.
  reg [4:0] expected_rec[0:MAX_ENTRIES-1];
  integer rec_expected = 0;
  integer rec_taken = 0;

  task automatic report_error(input [8*64-1:0] what);
    begin
      errors = errors + 1;
      $display("ERROR cycle %0d: %0s", cycle, what);
    end
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Fixed back-pressure patterns: the model's verdicts do not depend on timing below the
  // timeout, and the stalls exercise res_tx's buffer and the walker's wait for x_ready.
  always @(negedge clk) begin
    res_ready <= (cycle % 4) != 3;
    x_ready   <= (cycle % 5) != 4;
  end

  // ---------------------------------------------------------------- checks at each edge
  // Outputs are sampled at the rising edge, before the flops update, with inputs set at the
  // falling edge: a transfer happens at an edge that sees valid and ready both high.
  always @(posedge clk) begin
    if (checking) begin
      if ((^control_outputs) === 1'bx && errors < 20) begin
        $display("ERROR cycle %0d: control output unknown: cmd_ready res_valid x_valid y_ready",
                 cycle,
                 " busy lin_rec_valid lin_rec_checked lin_rec_mismatch lin_alarm fail irq = %b",
                 control_outputs);
        errors = errors + 1;
      end
      if (res_valid === 1'b1 && res_ready) begin
        if (res_taken >= res_expected) begin
          $display("ERROR cycle %0d: unexpected result word %h", cycle, res_data);
          errors = errors + 1;
        end else if (res_data !== expected_res[res_taken]) begin
          $display("ERROR cycle %0d: result word %0d is %h, expected %h", cycle, res_taken,
                   res_data, expected_res[res_taken]);
          errors = errors + 1;
        end
        res_taken = res_taken + 1;
      end
      if (x_valid === 1'b1 && (^x_data) === 1'bx) report_error("x_data unknown while x_valid");
      if (lin_rec_valid === 1'b1) begin
        if (rec_taken >= rec_expected) begin
          report_error("unexpected lin_chk record");
        end else if (lin_rec_checked !== expected_rec[rec_taken][0]
                     || lin_rec_mismatch !== expected_rec[rec_taken][1]
                     || lin_alarm !== expected_rec[rec_taken][4]
                     || (expected_rec[rec_taken][0] && lin_rec_u !== expected_rec[rec_taken][3:2]))
        begin
          $display("ERROR cycle %0d: lin record %0d: checked %b mismatch %b u %b alarm %b,", cycle,
                   rec_taken, lin_rec_checked, lin_rec_mismatch, lin_rec_u, lin_alarm,
                   " expected %b %b %b %b", expected_rec[rec_taken][0], expected_rec[rec_taken][1],
                   expected_rec[rec_taken][3:2], expected_rec[rec_taken][4]);
          errors = errors + 1;
        end
        rec_taken = rec_taken + 1;
      end
    end
  end

  // ---------------------------------------------------------------- target
  // Table-driven Mealy machine: takes x whenever x_ready is high and answers in the next cycle.
  reg [3:0] target_next[0:15][0:15];
  reg [3:0] target_out[0:15][0:15];
  reg [3:0] target_state = 4'd0;
  reg x_was_taken = 1'b0;
  reg [1:0] taken_symbol = 2'd0;

  always @(posedge clk) begin
    x_was_taken  <= checking && x_valid === 1'b1 && x_ready;
    taken_symbol <= x_data;
  end

  always @(negedge clk) begin
    y_valid <= 1'b0;
    if (x_was_taken) begin
      if ((^target_next[target_state][taken_symbol]) === 1'bx) begin
        report_error("symbol outside the target's table");
      end
      y_valid <= 1'b1;
      y_data <= target_out[target_state][taken_symbol][1:0];
      target_state <= target_next[target_state][taken_symbol];
    end
  end

  // ---------------------------------------------------------------- host
  task automatic send_command(input [31:0] word);
    begin
      @(negedge clk);
      cmd_valid <= 1'b1;
      cmd_data  <= word;
      @(posedge clk);
      while (cmd_ready !== 1'b1) @(posedge clk);
      @(negedge clk);
      cmd_valid <= 1'b0;
    end
  endtask

  task automatic send_sample(input [1:0] applied_u, input [3:0] outputs);
    begin
      @(negedge clk);
      lin_valid <= 1'b1;
      lin_u <= applied_u;
      lin_y <= outputs;
      @(negedge clk);
      lin_valid <= 1'b0;
    end
  endtask

  // Waits until every expected word and record has arrived, then a little longer for extras.
  task automatic wait_expected;
    integer waited;
    begin
      waited = 0;
      while ((res_taken < res_expected || rec_taken < rec_expected) && waited < WAIT_LIMIT_CYCLES)
      begin
        @(posedge clk);
        waited = waited + 1;
      end
      if (waited >= WAIT_LIMIT_CYCLES) begin
        $display("ERROR cycle %0d: waited %0d cycles: %0d of %0d words, %0d of %0d records", cycle,
                 waited, res_taken, res_expected, rec_taken, rec_expected);
        errors = errors + 1;
      end
      repeat (QUIET_CYCLES) @(posedge clk);
    end
  endtask

  reg [8*256-1:0] vector_path;
  reg [8*16-1:0] op;
  reg [8*256-1:0] rest_of_line;
  integer vector_file;
  integer scanned;
  integer count;
  reg [31:0] word;
  reg [3:0] state_field;
  reg [3:0] symbol_field;
  reg [3:0] next_field;
  reg [3:0] out_field;
  reg [1:0] applied_u;
  reg [3:0] outputs;
  reg rec_checked;
  reg rec_mismatch;
  reg [1:0] rec_u;
  reg rec_alarm;
  reg done;

  // A vector line with fewer fields than its op needs ends the run as a failure.
  task automatic check_fields(input integer wanted);
    begin
      if (scanned != wanted) begin
        $display("ERROR: vector op %0s: %0d of %0d fields read", op, scanned, wanted);
        errors = errors + 1;
        done   = 1'b1;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("vectors=%s", vector_path)) begin
      $display("TEST FAILED: no +vectors=<file>");
      $finish;
    end
    vector_file = $fopen(vector_path, "r");
    if (vector_file == 0) begin
      $display("TEST FAILED: cannot open %0s", vector_path);
      $finish;
    end
    done = 1'b0;
    while (!done) begin
      scanned = $fscanf(vector_file, "%s", op);
      if (scanned != 1) begin
        report_error("vector file ends without end");
        done = 1'b1;
      end else if (op[7:0] == "#") begin
        scanned = $fgets(rest_of_line, vector_file);
      end else if (op == "reset") begin
        scanned = $fscanf(vector_file, "%d", count);
        check_fields(1);
        checking = 1'b0;
        rst_n <= 1'b0;
        repeat (count) @(posedge clk);
        @(negedge clk);
        rst_n <= 1'b1;
        checking = 1'b1;
        // First edge out of reset: the reset values of doc/spec.rst, "Ports".
        @(posedge clk);
        if (cmd_ready !== 1'b1 || res_valid !== 1'b0 || x_valid !== 1'b0 || y_ready !== 1'b1
            || busy !== 1'b0 || lin_rec_valid !== 1'b0 || lin_alarm !== 1'b0 || irq !== 1'b0) begin
          report_error("outputs after reset differ from the spec's reset values");
        end
      end else if (op == "mealy") begin
        scanned =
            $fscanf(vector_file, "%h %h %h %h", state_field, symbol_field, next_field, out_field);
        check_fields(4);
        target_next[state_field][symbol_field] = next_field;
        target_out[state_field][symbol_field]  = out_field;
      end else if (op == "init") begin
        scanned = $fscanf(vector_file, "%h", state_field);
        check_fields(1);
        target_state = state_field;
      end else if (op == "res") begin
        scanned = $fscanf(vector_file, "%h", word);
        check_fields(1);
        expected_res[res_expected] = word;
        res_expected = res_expected + 1;
      end else if (op == "cmd") begin
        scanned = $fscanf(vector_file, "%h", word);
        check_fields(1);
        send_command(word);
      end else if (op == "lin") begin
        scanned = $fscanf(
            vector_file,
            "%h %h %h %h %h %h",
            applied_u,
            outputs,
            rec_checked,
            rec_mismatch,
            rec_u,
            rec_alarm
        );
        check_fields(6);
        expected_rec[rec_expected] = {rec_alarm, rec_u, rec_mismatch, rec_checked};
        rec_expected = rec_expected + 1;
        send_sample(applied_u, outputs);
      end else if (op == "wait") begin
        wait_expected();
      end else if (op == "end") begin
        done = 1'b1;
      end else begin
        $display("ERROR: unknown vector op %0s", op);
        errors = errors + 1;
        done   = 1'b1;
      end
    end
    if (res_taken != res_expected || rec_taken != rec_expected) begin
      report_error("not every expected word or record arrived");
    end
    if (errors == 0 && res_expected > 0 && rec_expected > 0) begin
      $display("TEST PASSED: %0d result words and %0d lin_chk records as the model expects,",
               res_taken, rec_taken, " control outputs known in all %0d cycles", cycle);
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  // A hang is a failure.
  initial begin
    #(2 * CLK_HALF_NS * RUN_LIMIT_CYCLES);
    $display("TEST FAILED: time-out after %0d cycles", RUN_LIMIT_CYCLES);
    $finish;
  end

endmodule

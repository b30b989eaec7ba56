// tb_ls_gate: plain top-level bench of lin_solve for its synthesized netlist (and the RTL) in
// Icarus. Plays a vector file from tb/lin_solve/gate/gen_vectors.py: commands, tap samples and the
// expected result words from the Python model. Passes only if every expected word arrives in
// order, none other, and no control output is ever unknown after reset.
`timescale 1ns / 1ps
module tb_ls_gate;

  localparam int CLK_HALF_NS = 10;  // 50 MHz
  localparam int MAX_ENTRIES = 64;
  localparam int WAIT_LIMIT_CYCLES = 5000;
  localparam int RUN_LIMIT_CYCLES = 50000;
  // Cycles a wait goes on after the last expected word, to catch an extra one.
  localparam int QUIET_CYCLES = 40;

  // ---------------------------------------------------------------- ports
  // The bench drives every input from time 0; the design starts from X.
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg cmd_valid = 1'b0;
  reg [31:0] cmd_data = 32'd0;
  reg res_ready = 1'b0;
  reg lin_valid = 1'b0;
  reg [1:0] lin_u = 2'd0;
  reg [3:0] lin_y = 4'd0;
  wire cmd_ready;
  wire res_valid;
  wire [31:0] res_data;
  wire busy;

  lin_solve dut (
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

  // Every control output; each must be known in every cycle out of reset.
  wire [2:0] control_outputs = {cmd_ready, res_valid, busy};

  always #CLK_HALF_NS clk = ~clk;

  // ---------------------------------------------------------------- bookkeeping
  integer errors = 0;
  integer cycle = 0;
  reg checking = 1'b0;  // set once reset has been released
  reg [31:0] expected_res[0:MAX_ENTRIES-1];
  integer res_expected = 0;
  integer res_taken = 0;

  task automatic report_error(input [8*64-1:0] what);
    begin
      errors = errors + 1;
      $display("ERROR cycle %0d: %0s", cycle, what);
    end
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // A fixed back-pressure pattern on res: the words do not depend on it, and it exercises the
  // report unit's hold of a word.
  always @(negedge clk) res_ready <= (cycle % 4) != 3;

  // ---------------------------------------------------------------- checks at each edge
  // Outputs are sampled at the rising edge with inputs set at the falling edge: a transfer
  // happens at an edge that sees valid and ready both high.
  always @(posedge clk) begin
    if (checking) begin
      if ((^control_outputs) === 1'bx && errors < 20) begin
        $display("ERROR cycle %0d: control output unknown: cmd_ready res_valid busy = %b", cycle,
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
    end
  endtask

  task automatic end_samples;
    begin
      @(negedge clk);
      lin_valid <= 1'b0;
    end
  endtask

  // Waits until every expected word has arrived, then a little longer for extras.
  task automatic wait_expected;
    integer waited;
    begin
      waited = 0;
      while (res_taken < res_expected && waited < WAIT_LIMIT_CYCLES) begin
        @(posedge clk);
        waited = waited + 1;
      end
      if (waited >= WAIT_LIMIT_CYCLES) begin
        $display("ERROR cycle %0d: waited %0d cycles: %0d of %0d words", cycle, waited, res_taken,
                 res_expected);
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
  reg [1:0] applied_u;
  reg [3:0] outputs;
  reg in_samples;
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
    in_samples = 1'b0;
    while (!done) begin
      scanned = $fscanf(vector_file, "%s", op);
      if (scanned != 1) begin
        report_error("vector file ends without end");
        done = 1'b1;
      end else if (op[7:0] == "#") begin
        scanned = $fgets(rest_of_line, vector_file);
      end else begin
        // Consecutive tap lines are samples in consecutive cycles; any other op ends the run.
        if (op != "tap" && in_samples) begin
          end_samples();
          in_samples = 1'b0;
        end
        if (op == "reset") begin
          scanned = $fscanf(vector_file, "%d", count);
          check_fields(1);
          checking = 1'b0;
          rst_n <= 1'b0;
          repeat (count) @(posedge clk);
          @(negedge clk);
          rst_n <= 1'b1;
          checking = 1'b1;
          // First edge out of reset: the reset values of doc/lin_solve.rst.
          @(posedge clk);
          if (cmd_ready !== 1'b1 || res_valid !== 1'b0 || busy !== 1'b0) begin
            report_error("outputs after reset differ from the spec's reset values");
          end
        end else if (op == "res") begin
          scanned = $fscanf(vector_file, "%h", word);
          check_fields(1);
          expected_res[res_expected] = word;
          res_expected = res_expected + 1;
        end else if (op == "cmd") begin
          scanned = $fscanf(vector_file, "%h", word);
          check_fields(1);
          send_command(word);
        end else if (op == "idle") begin
          scanned = $fscanf(vector_file, "%d", count);
          check_fields(1);
          repeat (count) @(negedge clk);
        end else if (op == "tap") begin
          scanned = $fscanf(vector_file, "%h %h", applied_u, outputs);
          check_fields(2);
          send_sample(applied_u, outputs);
          in_samples = 1'b1;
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
    end
    if (res_taken != res_expected) begin
      report_error("not every expected word arrived");
    end
    if (errors == 0 && res_expected > 0) begin
      $display("TEST PASSED: %0d result words as the model expects,", res_taken,
               " control outputs known in all %0d cycles", cycle);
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

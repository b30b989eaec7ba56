// tb_unit_pkg: error counting, compare helpers and the single final result line shared by the
// unit benches; the clock, reset and cycle watchdog are in tb_clk_rst_if.
package tb_unit_pkg;

  int cycle_now = 0;  // rising edges seen, kept by tb_clk_rst_if
  int error_count = 0;
  int check_count = 0;
  int error_limit = 10;  // the test stops after this many errors
  string test_name = "";

  function automatic void test_start(input string name);
    test_name   = name;
    error_count = 0;
    check_count = 0;
    if (!$value$plusargs("error_limit=%d", error_limit)) error_limit = 10;
  endfunction

  // Ends the test at once: one TEST FAILED line and a non-zero exit status.
  function automatic void fatal_error(input string msg);
    $display("ERROR [cycle %0d] %s", cycle_now, msg);
    $display("TEST FAILED %s: %0d errors, %0d checks; stopped: %s", test_name, error_count + 1,
             check_count, msg);
    $fatal(1, "%s", msg);
  endfunction

  function automatic void error(input string msg);
    error_count++;
    $display("ERROR [cycle %0d] %s", cycle_now, msg);
    if (error_count >= error_limit) fatal_error("too many errors");
  endfunction

  // One checked condition; returns it so that a caller can skip dependent checks.
  function automatic bit check(input bit ok, input string msg);
    check_count++;
    if (!ok) error(msg);
    return ok;
  endfunction

  // Four-state compare: an X or Z where a value is expected is a mismatch.
  function automatic bit check_eq(input logic [63:0] got, input logic [63:0] want,
                                  input string what);
    check_count++;
    if (got !== want) begin
      error($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, want));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit check_known(input logic [63:0] value, input string what);
    check_count++;
    if ($isunknown(value)) begin
      error($sformatf("%s unknown: %b", what, value));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // The one result line of the test; a test that checked nothing has not passed.
  function automatic void test_finish(input int min_checks = 1);
    if (check_count < min_checks)
      fatal_error($sformatf("only %0d checks made, at least %0d needed", check_count, min_checks));
    if (error_count != 0) begin
      $display("TEST FAILED %s: %0d errors, %0d checks", test_name, error_count, check_count);
      $fatal(1, "%0d errors", error_count);
    end
    $display("TEST PASSED %s (%0d checks, %0d cycles)", test_name, check_count, cycle_now);
    $finish;
  endfunction

endpackage

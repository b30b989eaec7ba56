// tb_clk_rst_if: clock, synchronous active-low reset and cycle watchdog of a unit bench. The
// watchdog fails the test after WATCHDOG_CYC rising edges (+max_cycles=N overrides it).
interface tb_clk_rst_if #(
    parameter int HALF_PERIOD  = 5,
    parameter int WATCHDOG_CYC = 1_000_000
);
  logic clk;
  logic rst_n;
  int   watchdog_cyc;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    if (!$value$plusargs("max_cycles=%d", watchdog_cyc)) watchdog_cyc = WATCHDOG_CYC;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // Nonblocking, so every posedge process of the bench reads the same count at an edge.
  always @(posedge clk) begin
    tb_unit_pkg::cycle_now <= tb_unit_pkg::cycle_now + 1;
    if (tb_unit_pkg::cycle_now >= watchdog_cyc)
      tb_unit_pkg::fatal_error($sformatf("watchdog: no end after %0d cycles", watchdog_cyc));
  end

  // Waits for count falling edges, where the benches drive their inputs.
  task automatic wait_cycles(input int count = 1);
    repeat (count) @(negedge clk);
  endtask

  // rst_n low from the next falling edge for count rising edges.
  task automatic reset(input int count = 3);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (count) @(negedge clk);
    rst_n = 1'b1;
  endtask
endinterface

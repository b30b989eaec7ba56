# lin_solve timing constraints: one 50 MHz clock, 20 % of the period on every other port.
current_design lin_solve

set clk_period 20.0
set io_delay [expr {$clk_period * 0.2}]

create_clock -name clk -period $clk_period [get_ports clk]
set_input_delay $io_delay -clock clk [all_inputs -no_clocks]
set_output_delay $io_delay -clock clk [all_outputs]

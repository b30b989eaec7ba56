# lin_solve timing constraints, production style (as twig_seq's): 50 MHz core clock (CLOCK_PERIOD_NS overrides),
# clock uncertainty and transition, a sky130hd driver on every input and a load on every output,
# I/O delays of 20 % of the period against a virtual clock that carries the core clock's insertion delay.
current_design lin_solve

# The lin_solve release 1.0 clock is 50 MHz; the 100 MHz timing run sets CLOCK_PERIOD_NS=10.
set clk_period 20.0
if {[info exists ::env(CLOCK_PERIOD_NS)]} {
  set clk_period $::env(CLOCK_PERIOD_NS)
}
# Insertion delay of the on-chip clock tree, about 1.8 ns at the slow corner on the release 1.0
# layout. The SoC launches and captures the I/O signals from its own tree, which has about the
# same insertion, so the virtual clock carries it as source latency: no I/O path gains the tree's
# delay as credit. -source is needed, as a plain latency on a virtual clock is dropped after CTS.
set clk_insertion 1.8
# Setup uncertainty: PLL jitter (about 0.1 ns) plus margin for on-chip variation the flow's
# single-corner analysis does not model. Hold: skew margin for the post-CTS tree.
set setup_uncertainty [expr {$clk_period * 0.03}]
set hold_uncertainty 0.1
# Clock edge rate before CTS; after CTS the propagated tree's own slews are used.
set clk_transition 0.15
set io_delay [expr {$clk_period * 0.2}]
# Inputs are driven by an SoC flop through a buffer; outputs drive about four gate inputs and
# their wire (sky130_fd_sc_hd input pins are 0.002 to 0.005 pF).
set input_driver sky130_fd_sc_hd__buf_2
set output_load 0.02

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_latency $clk_insertion [get_clocks clk]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]
set_clock_transition $clk_transition [get_clocks clk]

create_clock -name vclk -period $clk_period
set_clock_latency -source $clk_insertion [get_clocks vclk]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks vclk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks vclk]

set_input_delay $io_delay -clock vclk [all_inputs -no_clocks]
set_output_delay $io_delay -clock vclk [all_outputs]
set_driving_cell -lib_cell $input_driver -pin X [all_inputs -no_clocks]
set_load $output_load [all_outputs]

# twig_seq timing constraints, production style: 100 MHz core clock (50 MHz floor by CLOCK_PERIOD_NS=20),
# clock uncertainty and transition, a sky130hd driver on every input and a load on every output,
# I/O delays of 20 % of the period (latest) and 0 ns (earliest) against a virtual clock whose source latency
# spans the insertion delay of a tree as deep as ours at the fast and the slow corner.
current_design twig_seq

# The release 2.0 target is 10 ns; a 50 MHz run sets CLOCK_PERIOD_NS=20 in the environment.
set clk_period 10.0
if {[info exists ::env(CLOCK_PERIOD_NS)]} {
  set clk_period $::env(CLOCK_PERIOD_NS)
}
# Insertion delay of the on-chip clock tree: 1.88 to 2.06 ns at the slow corner and 0.77 to 0.84 ns at
# the fast one (report_clock_latency on a 50 MHz layout of this RTL, after clock-tree synthesis), rounded outward.
# The SoC launches and captures the I/O signals from its own tree, as deep as ours, so the virtual
# clock carries that whole span as early and late source latency: setup launches inputs late and
# captures outputs early, hold launches inputs early and captures outputs late, at both corners, so
# no I/O path gains the on-chip tree's delay as credit. -source is needed, as a plain latency on a
# virtual clock is dropped after CTS.
set clk_insertion 2.1
set clk_insertion_early 0.7
# Setup uncertainty: PLL jitter (about 0.1 ns) plus margin for on-chip variation the flow's
# single-corner analysis does not model. Hold: skew margin for the post-CTS tree.
set setup_uncertainty [expr {$clk_period * 0.03}]
set hold_uncertainty 0.1
# Clock edge rate before CTS; after CTS the propagated tree's own slews are used.
set clk_transition 0.15
# Latest change of an input and setup budget of an output: the SoC's share of each I/O cycle.
set io_delay [expr {$clk_period * 0.2}]
# Earliest change of an input: an SoC flop may change it as soon as its clock edge arrives (no
# clock-to-output credit). Output hold: the pin feeds an SoC flop directly, its hold time within the
# hold uncertainty.
set io_delay_min 0.0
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
set_clock_latency -source -early $clk_insertion_early [get_clocks vclk]
set_clock_latency -source -late $clk_insertion [get_clocks vclk]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks vclk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks vclk]

set_input_delay -max $io_delay -clock vclk [all_inputs -no_clocks]
set_input_delay -min $io_delay_min -clock vclk [all_inputs -no_clocks]
set_output_delay -max $io_delay -clock vclk [all_outputs]
set_output_delay -min $io_delay_min -clock vclk [all_outputs]
set_driving_cell -lib_cell $input_driver -pin X [all_inputs -no_clocks]
set_load $output_load [all_outputs]

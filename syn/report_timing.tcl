# Pre-layout timing of twig_seq after floorplan (data pins only: resets are not yet buffered):
# worst setup slack per corner, the worst path into each unit's registers at the slow corner,
# and the whole response-accept path (from y_data), whose cells show what lies on it.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 2_floorplan.odb 2_floorplan.sdc

foreach corner {slow fast} {
  puts "== worst setup slack, corner $corner"
  report_checks -path_delay max -corner $corner -format slack_only -digits 3
}
set units {u_walker u_tree_bank u_validator u_cmd_rx u_lin_chk u_res_tx u_period_tmr u_trace_buf u_irq_ctl}
foreach unit $units {
  set pins [get_pins -quiet -hierarchical ${unit}*/D]
  if {[llength $pins] == 0} {
    puts "TIMING_UNIT $unit no-registers"
    continue
  }
  set path [lindex [find_timing_paths -path_delay max -corner slow -to $pins -sort_by_slack] 0]
  puts [format "TIMING_UNIT %s %.3f %s" $unit [expr {[$path slack] * 1e9}] [get_full_name [$path pin]]]
}
set accept [lindex [find_timing_paths -path_delay max -corner slow -from [get_ports {y_data[*]}] \
  -sort_by_slack] 0]
puts [format "TIMING_ACCEPT y_data %.3f %s" [expr {[$accept slack] * 1e9}] [get_full_name [$accept pin]]]
puts "== response-accept path (from y_data), slow corner"
report_checks -path_delay max -corner slow -from [get_ports {y_data[*]}] -fields {fanout} -digits 3
puts "== worst path, slow corner"
report_checks -path_delay max -corner slow -fields {fanout} -digits 3
puts "TIMING_DONE"

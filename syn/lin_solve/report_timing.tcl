# Pre-route timing of lin_solve after floorplan: worst setup slack per corner, the worst path
# overall and the worst path into ls_elim's pivot rows (the one-cycle reduce-and-insert).
source $::env(SCRIPTS_DIR)/load.tcl
load_design 2_floorplan.odb 2_floorplan.sdc

foreach corner {slow fast} {
  puts "== worst setup slack, corner $corner"
  report_checks -path_delay max -corner $corner -format slack_only -digits 2
}
report_checks -path_delay max -corner slow -format end -group_path_count 5
report_checks -path_delay max -corner slow -to [get_pins -hierarchical u_ls_elim.piv*/D] \
  -fields {fanout} -digits 2
